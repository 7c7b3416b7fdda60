// Types, limits and tables of the mode decision unit
// Some limits are only read by assertions, so unused ones are not flagged
/* verilator lint_off UNUSEDPARAM */
package alr_md_pkg;

  import alr_pkg::*;

  // Bin guard of the S4 slot
  localparam int unsigned GuardBudget = 2850;
  localparam int unsigned GuardW = 16;
  localparam int unsigned ChargeW = 14;
  // Reserve of a CTU by its place in the row, picture type, format and SAO
  localparam int unsigned ReserveStartI = 210;
  localparam int unsigned ReserveStartP = 144;
  localparam int unsigned ReserveStartRow = 30;
  localparam int unsigned ReserveStartCtu = 2;
  localparam int unsigned ReserveSaoMain10 = 125;
  localparam int unsigned ReserveSaoMain = 53;
  localparam int unsigned ReserveFixed = 7;
  localparam int unsigned ReserveTailRow = 9;
  localparam int unsigned ReserveTailCtu = 3;
  localparam int unsigned ReserveMargin = 16;
  localparam int unsigned ReserveW = 9;
  // Bin pressure offsets on the quantizer target
  localparam int unsigned PressureMax = 12;
  localparam int unsigned PressureW = 4;

  // Cycle guard of the S2 slot: charges in cycles, indexed by log2 of the CU size minus 3
  localparam int unsigned CycleBudget = 2850;
  localparam int unsigned CycleW = 13;
  localparam int unsigned CycleLevels = 7;
  // First level that drops each evaluation
  localparam int unsigned LevelNoNxN = 1;
  localparam int unsigned LevelOneCand = 2;
  localparam int unsigned LevelNoQuarter = 3;
  localparam int unsigned LevelNoHalf = 4;
  localparam int unsigned LevelNoIntraCheck = 5;
  localparam int unsigned LevelNoMergeRes = 6;
  localparam int unsigned ChargeCtu = 120;
  localparam int unsigned ChargeCuBase = 12;
  localparam int unsigned ChargeLists = 6;
  localparam int unsigned ChargeSnap = 1;
  localparam int unsigned ChargeLoop4 = 49;
  localparam int unsigned ChargeFinalNxN = 25;
  localparam int unsigned ChargeRefineBase = 29;
  localparam logic [2:0][8:0] ChargeSkip = {9'd163, 9'd74, 9'd59};
  localparam logic [2:0][8:0] ChargeMergeRes = {9'd71, 9'd36, 9'd29};
  localparam logic [2:0][8:0] ChargeInterRes = {9'd100, 9'd55, 9'd40};
  localparam logic [2:0][8:0] ChargeCand3 = {9'd160, 9'd50, 9'd24};
  localparam logic [2:0][8:0] ChargeCand1 = {9'd60, 9'd24, 9'd12};
  localparam logic [2:0][8:0] ChargeIntraRes = {9'd70, 9'd35, 9'd20};
  localparam logic [2:0][8:0] ChargeFinal = {9'd301, 9'd131, 9'd73};
  localparam logic [2:0][8:0] ChargeFinalSkip = {9'd101, 9'd33, 9'd25};

  localparam int unsigned CostW = 48;
  localparam int unsigned RateW = 24;
  localparam int unsigned DistW = 40;
  localparam logic [CostW-1:0] CostMax = '1;

  // Sample stores: luma rows 0..31, then Cb rows 0..15 and Cr rows 0..15
  localparam int unsigned StoreRows = 64;
  localparam int unsigned LumaRows = 32;
  localparam int unsigned ChromaRows = 16;

  // Intra mode constants
  localparam logic [5:0] ModePlanar = 6'd0;
  localparam logic [5:0] ModeDc = 6'd1;
  localparam logic [5:0] ModeVer = 6'd26;
  localparam logic [2:0] ChromaDm = 3'd4;

  // Per 4x4 block of the CTU: motion, mode and transform facts
  typedef struct packed {
    logic       inter;
    logic       nz;
    mv_t        mv;
    logic [5:0] mode;
    logic [5:0] tu_id;
    logic [5:0] pu_id;
  } blk_info_t;

  // Per 4 luma columns in the row-above line: what the next row needs
  typedef struct packed {
    logic inter;
    logic nz;
    mv_t  mv;
  } line_info_t;

  // Final jobs are tagged {component, TU}; evaluation jobs have their own tags
  localparam logic [1:0] TagCompY = 2'd0;
  localparam logic [1:0] TagCompCb = 2'd1;
  localparam logic [1:0] TagCompCr = 2'd2;
  localparam logic [3:0] TagMerge = 4'd8;
  localparam logic [3:0] TagIntra = 4'd9;

  // Sequencer states of alr_md_seq
  typedef enum logic [5:0] {
    SIdle,
    SPrep,
    SWalk,
    SCuStart,
    SCuLevel,
    SMrgReq,
    SMrgWait,
    SSkipIssue,
    SSkipWait,
    SMergePred,
    SMergeTq,
    SPuReq,
    SPuWait,
    SPuSnap,
    SRefIssue,
    SRefWait,
    SPuFix,
    SInterPred,
    SInterTq,
    SEvalWait,
    SDecideCost,
    SCandNbr,
    SCandRun,
    SIntraPred,
    SIntraTq,
    SDecide,
    SFinPred,
    SFinPredWait,
    SFinTq,
    SFinTqWait,
    SFinIpNbr,
    SFinIpCmd,
    SFinIpCopy,
    SChromaJobs,
    SIntraCopy,
    SFinIpWait,
    SFinIpTq,
    SFinIpDone,
    SCuWait,
    SCtuEnd,
    SCtuWait
  } md_state_e;

  // One CU of the walk
  typedef struct packed {
    logic [4:0] node;
    logic [4:0] x;
    logic [4:0] y;
    logic [2:0] log2_size;
    part_mode_e part;
    logic       intra_only;
    logic       nxn;
  } cu_desc_t;

  // A block placed into the CTU store by a prediction or reconstruction beat
  typedef struct packed {
    comp_e      comp;
    logic [4:0] x;
    logic [4:0] y;
    logic [2:0] log2_w;
    logic [5:0] h;
  } blk_place_t;

  // Coefficient scan of a block, numbered as HEVC's scanIdx
  typedef enum logic [1:0] {
    ScanDiag = 2'd0,
    ScanHor  = 2'd1,
    ScanVer  = 2'd2
  } scan_e;

  // One transform job: an evaluation (stats only) or a final TU
  typedef struct packed {
    blk_place_t        place;
    logic              final_pass;
    logic              dst;
    logic              intra;
    scan_e             scan;
    logic signed [7:0] qp;
    logic [3:0]        tag;
  } tu_job_t;

  // Luma position of a TU or PU in the CU, z-order within the CU
  typedef struct packed {
    logic [4:0] x;
    logic [4:0] y;
    logic [5:0] w;
    logic [5:0] h;
  } rect_t;

  // A decided CU whose transforms are still running while the next CU is
  // evaluated, with what its syntax record and neighbour facts need
  typedef struct packed {
    logic [3:0]      idx;
    cu_desc_t        cu;
    pred_e           choice;
    logic            choice_merge;
    logic            two_pus;
    logic            luma_split;
    rect_t [1:0]     pu_box;
    logic [2:0]      skip_idx;
    mv_t [4:0]       merge_list;
    logic [1:0]      merge_flag;
    logic [1:0][2:0] merge_idx;
    logic [1:0]      mvp_flag;
    mv_t [1:0]       mvd;
    mv_t [1:0]       mv;
    logic [3:0][5:0] best_mode;
    logic [3:0]      prev_flag;
    logic [3:0][1:0] mpm_idx;
    logic [3:0][4:0] rem;
    logic [2:0]      guard_level;
  } cu_snap_t;

  // Generated by gen_md_tables.py, q = QP + QpBdOffsetY
  localparam logic [63:0][11:0] AzbThr = {
    12'd1825,
    12'd1625,
    12'd1448,
    12'd1290,
    12'd1149,
    12'd1024,
    12'd912,
    12'd813,
    12'd724,
    12'd645,
    12'd575,
    12'd512,
    12'd456,
    12'd406,
    12'd362,
    12'd323,
    12'd287,
    12'd256,
    12'd228,
    12'd203,
    12'd181,
    12'd161,
    12'd144,
    12'd128,
    12'd114,
    12'd102,
    12'd91,
    12'd81,
    12'd72,
    12'd64,
    12'd57,
    12'd51,
    12'd45,
    12'd40,
    12'd36,
    12'd32,
    12'd29,
    12'd25,
    12'd23,
    12'd20,
    12'd18,
    12'd16,
    12'd14,
    12'd13,
    12'd11,
    12'd10,
    12'd9,
    12'd8,
    12'd7,
    12'd6,
    12'd6,
    12'd5,
    12'd4,
    12'd4,
    12'd4,
    12'd3,
    12'd3,
    12'd3,
    12'd2,
    12'd2,
    12'd2,
    12'd2,
    12'd1,
    12'd1
  };
  // Generated by gen_md_tables.py, raster position of each 4x4 diagonal scan position
  localparam logic [15:0][3:0] DiagRaster4 = {
    4'd15,
    4'd11,
    4'd14,
    4'd7,
    4'd10,
    4'd13,
    4'd3,
    4'd6,
    4'd9,
    4'd12,
    4'd2,
    4'd5,
    4'd8,
    4'd1,
    4'd4,
    4'd0
  };
  // Generated by gen_md_tables.py, 4x4 diagonal scan position of each raster position
  localparam logic [15:0][3:0] DiagIndex4 = {
    4'd15,
    4'd13,
    4'd10,
    4'd6,
    4'd14,
    4'd11,
    4'd7,
    4'd3,
    4'd12,
    4'd8,
    4'd4,
    4'd1,
    4'd9,
    4'd5,
    4'd2,
    4'd0
  };
  // Generated by gen_md_tables.py, 8x8 diagonal scan position of each raster position
  localparam logic [63:0][5:0] DiagIndex8 = {
    6'd63,
    6'd61,
    6'd58,
    6'd54,
    6'd49,
    6'd43,
    6'd36,
    6'd28,
    6'd62,
    6'd59,
    6'd55,
    6'd50,
    6'd44,
    6'd37,
    6'd29,
    6'd21,
    6'd60,
    6'd56,
    6'd51,
    6'd45,
    6'd38,
    6'd30,
    6'd22,
    6'd15,
    6'd57,
    6'd52,
    6'd46,
    6'd39,
    6'd31,
    6'd23,
    6'd16,
    6'd10,
    6'd53,
    6'd47,
    6'd40,
    6'd32,
    6'd24,
    6'd17,
    6'd11,
    6'd6,
    6'd48,
    6'd41,
    6'd33,
    6'd25,
    6'd18,
    6'd12,
    6'd7,
    6'd3,
    6'd42,
    6'd34,
    6'd26,
    6'd19,
    6'd13,
    6'd8,
    6'd4,
    6'd1,
    6'd35,
    6'd27,
    6'd20,
    6'd14,
    6'd9,
    6'd5,
    6'd2,
    6'd0
  };
  // Generated by gen_md_tables.py, group index of a last position
  localparam logic [31:0][3:0] LastGroup = {
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd9,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd8,
    4'd7,
    4'd7,
    4'd7,
    4'd7,
    4'd6,
    4'd6,
    4'd6,
    4'd6,
    4'd5,
    4'd5,
    4'd4,
    4'd4,
    4'd3,
    4'd2,
    4'd1,
    4'd0
  };


  // Scan of an intra 4x4 block or intra 8x8 luma block follows its mode
  function automatic scan_e block_scan(input logic intra, input comp_e comp,
                                       input logic [2:0] log2_size, input logic [5:0] mode);
    scan_e scan;
    scan = ScanDiag;
    if (intra && (log2_size == 3'd2 || (log2_size == 3'd3 && comp == CompY))) begin
      if (mode >= 6'd6 && mode <= 6'd14) begin
        scan = ScanVer;
      end else if (mode >= 6'd22 && mode <= 6'd30) begin
        scan = ScanHor;
      end
    end
    return scan;
  endfunction

  // z-scan address of a 4x4 block of the CTU
  function automatic logic [5:0] zaddr(input logic [2:0] bx, input logic [2:0] by);
    return {by[2], bx[2], by[1], bx[1], by[0], bx[0]};
  endfunction

  // Length of the order-1 Exp-Golomb code of v
  function automatic logic [5:0] eg1_len(input logic [15:0] v);
    logic [15:0] half;
    logic [ 4:0] msb;
    half = (v >> 1) + 16'd1;
    msb  = '0;
    for (int b = 0; b < 16; b++) begin
      if (half[b]) begin
        msb = 5'(b);
      end
    end
    return 6'({msb, 1'b0}) + 6'd2;
  endfunction

  // Bits of one vector difference component
  function automatic logic [6:0] mvd_bits(input logic signed [15:0] d);
    logic [15:0] mag;
    mag = d[15] ? 16'(-d) : 16'(d);
    if (mag == '0) begin
      return 7'd1;
    end else if (mag == 16'd1) begin
      return 7'd3;
    end
    return 7'd3 + 7'(eg1_len(mag - 16'd2));
  endfunction

  function automatic logic [2:0] merge_idx_bits(input logic [2:0] idx);
    return (idx >= 3'd3) ? 3'd4 : idx + 3'd1;
  endfunction

  // Coding of a PU vector: merge with the lowest matching index, else AMVP
  // with the predictor whose difference costs fewer bits. Blocked entries
  // (refresh, Merge and AMVP page) never match and are never the predictor.
  typedef struct packed {
    logic       merge;
    logic [2:0] merge_idx;
    logic       mvp_flag;
    logic [8:0] rate;
  } pu_code_t;

  function automatic pu_code_t pu_code(input mv_t v, input mv_t [4:0] merge, input mv_t [1:0] amvp,
                                       input logic [4:0] merge_block, input logic [1:0] amvp_block);
    pu_code_t c;
    logic [8:0] bits0;
    logic [8:0] bits1;
    logic use1;
    c = '0;
    for (int m = 4; m >= 0; m--) begin
      if (merge[m] == v && !merge_block[m]) begin
        c.merge = 1'b1;
        c.merge_idx = 3'(m);
      end
    end
    bits0 = 9'(mvd_bits(v.x - amvp[0].x)) + 9'(mvd_bits(v.y - amvp[0].y));
    bits1 = 9'(mvd_bits(v.x - amvp[1].x)) + 9'(mvd_bits(v.y - amvp[1].y));
    use1 = amvp_block[0] || (!amvp_block[1] && (bits1 < bits0));
    c.mvp_flag = !c.merge && use1;
    c.rate = c.merge ? 9'd1 + 9'(merge_idx_bits(c.merge_idx)) : 9'd2 + (use1 ? bits1 : bits0);
    return c;
  endfunction

  // Merge list entry. An index past the five entries reads entry 0, which
  // keeps the netlist defined there.
  function automatic mv_t merge_entry(input mv_t [4:0] list, input logic [2:0] idx);
    mv_t entry;
    entry = list[0];
    for (int m = 1; m < 5; m++) begin
      if (idx == 3'(m)) begin
        entry = list[m];
      end
    end
    return entry;
  endfunction

  // PU rectangle of a PartMode inside a CU of the given size
  function automatic rect_t pu_rect(input part_mode_e part, input logic [5:0] size,
                                    input logic idx);
    rect_t r;
    logic [5:0] half;
    logic [5:0] quarter;
    half = size >> 1;
    quarter = size >> 2;
    r = '{x: 5'd0, y: 5'd0, w: size, h: size};
    unique case (part)
      Part2NxN: begin
        r.h = half;
        r.y = idx ? 5'(half) : 5'd0;
      end
      PartNx2N: begin
        r.w = half;
        r.x = idx ? 5'(half) : 5'd0;
      end
      Part2NxnU: begin
        r.h = idx ? size - quarter : quarter;
        r.y = idx ? 5'(quarter) : 5'd0;
      end
      Part2NxnD: begin
        r.h = idx ? quarter : size - quarter;
        r.y = idx ? 5'(size - quarter) : 5'd0;
      end
      PartnLx2N: begin
        r.w = idx ? size - quarter : quarter;
        r.x = idx ? 5'(quarter) : 5'd0;
      end
      PartnRx2N: begin
        r.w = idx ? quarter : size - quarter;
        r.x = idx ? 5'(size - quarter) : 5'd0;
      end
      default: begin
        r.w = size;
        r.h = size;
      end
    endcase
    return r;
  endfunction

  // QpC of 4:2:0 with zero chroma offsets
  function automatic logic signed [6:0] chroma_qp(input logic signed [6:0] qpi);
    logic signed [6:0] qpc;
    if (qpi < 7'sd30) begin
      qpc = qpi;
    end else if (qpi > 7'sd43) begin
      qpc = qpi - 7'sd6;
    end else begin
      unique case (qpi)
        7'sd30:  qpc = 7'sd29;
        7'sd31:  qpc = 7'sd30;
        7'sd32:  qpc = 7'sd31;
        7'sd33:  qpc = 7'sd32;
        7'sd34:  qpc = 7'sd33;
        7'sd35:  qpc = 7'sd33;
        7'sd36:  qpc = 7'sd34;
        7'sd37:  qpc = 7'sd34;
        7'sd38:  qpc = 7'sd35;
        7'sd39:  qpc = 7'sd35;
        7'sd40:  qpc = 7'sd36;
        7'sd41:  qpc = 7'sd36;
        7'sd42:  qpc = 7'sd37;
        default: qpc = 7'sd37;
      endcase
    end
    return qpc;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
