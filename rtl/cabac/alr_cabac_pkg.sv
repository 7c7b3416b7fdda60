// Internal records and constant tables of alr_cabac
package alr_cabac_pkg;

  // Context variables, one flat index space for both initialization types
  localparam int unsigned NumCtx = 139;
  localparam int unsigned CtxW = 8;

  localparam int unsigned CtxSaoMerge = 0;
  localparam int unsigned CtxSaoType = 1;
  localparam int unsigned CtxSplit = 2;
  localparam int unsigned CtxSkip = 5;
  localparam int unsigned CtxPredMode = 8;
  localparam int unsigned CtxPartMode = 9;
  localparam int unsigned CtxPrevIntra = 13;
  localparam int unsigned CtxChromaPred = 14;
  localparam int unsigned CtxMergeFlag = 15;
  localparam int unsigned CtxMergeIdx = 16;
  localparam int unsigned CtxMvdG0 = 17;
  localparam int unsigned CtxMvdG1 = 18;
  localparam int unsigned CtxMvpFlag = 19;
  localparam int unsigned CtxRqtRootCbf = 20;
  localparam int unsigned CtxCbfLuma = 21;
  localparam int unsigned CtxCbfChroma = 23;
  localparam int unsigned CtxDqp = 25;
  localparam int unsigned CtxLastX = 27;
  localparam int unsigned CtxLastY = 45;
  localparam int unsigned CtxCsbf = 63;
  localparam int unsigned CtxSig = 67;
  localparam int unsigned CtxGt1 = 109;
  localparam int unsigned CtxGt2 = 133;

  // Bin commands from the binarizer to the coder
  typedef enum logic [1:0] {
    CmdRegular = 2'd0,
    CmdBypass = 2'd1,
    CmdTerm = 2'd2,
    CmdStart = 2'd3
  } cmd_kind_e;

  // Bypass bins are right-aligned in bypass_value, the first bin being bit count-1.
  // A regular command may carry up to four bypass bins coded after its bin.
  typedef struct packed {
    cmd_kind_e       kind;
    logic [CtxW-1:0] ctx;
    logic            bin;
    logic [3:0]      bypass_value;
    logic [2:0]      count;
    logic            init_ctx;
    logic            ctu_end;
    logic            row_end;
  } bin_cmd_t;

  // Coder output after carry resolution: a byte, then a run of equal bytes
  localparam int unsigned RunW = 20;

  typedef struct packed {
    logic            has_byte;
    logic [7:0]      byte_value;
    logic [RunW-1:0] run_len;
    logic [7:0]      run_value;
    logic            has_tail;
    logic [7:0]      tail_value;
    logic            last;
  } coder_evt_t;

  // Bytes of an event still to be expanded
  typedef struct packed {
    logic            head;
    logic [RunW-1:0] run_left;
    logic            tail;
  } evt_left_t;

  // Bytes of the NAL path
  typedef struct packed {
    logic [7:0] value;
    logic       no_ep;
    logic       au_first;
    logic       nal_last;
    logic       row_end;
    logic       to_cabac;
  } nal_byte_t;

  // Output FIFO word
  typedef struct packed {
    logic [63:0] data;
    logic [3:0]  count;
    logic        au_first;
    logic        nal_last;
    logic        row_end;
  } out_word_t;

  // Residual block request from the CU sequencer
  typedef struct packed {
    alr_pkg::comp_e comp;
    logic [2:0]     log2_size;
    logic [4:0]     x;
    logic [4:0]     y;
    logic [1:0]     scan_idx;
  } resid_req_t;

  // Bypass string of up to 48 bins, first bin in bit 47
  localparam int unsigned StrW = 48;
  localparam int unsigned StrLenW = 6;

  typedef struct packed {
    logic [StrW-1:0]    bits;
    logic [StrLenW-1:0] len;
  } bin_str_t;

  // Initial values, typed from the HEVC context initialization tables
  localparam logic [7:0] CtxInitI[NumCtx] = '{
      153,
      200,
      139,
      141,
      157,
      154,
      154,
      154,
      154,
      184,
      154,
      154,
      154,
      184,
      63,
      154,
      154,
      154,
      154,
      154,
      154,
      111,
      141,
      94,
      138,
      154,
      154,
      110,
      110,
      124,
      125,
      140,
      153,
      125,
      127,
      140,
      109,
      111,
      143,
      127,
      111,
      79,
      108,
      123,
      63,
      110,
      110,
      124,
      125,
      140,
      153,
      125,
      127,
      140,
      109,
      111,
      143,
      127,
      111,
      79,
      108,
      123,
      63,
      91,
      171,
      134,
      141,
      111,
      111,
      125,
      110,
      110,
      94,
      124,
      108,
      124,
      107,
      125,
      141,
      179,
      153,
      125,
      107,
      125,
      141,
      179,
      153,
      125,
      107,
      125,
      141,
      179,
      153,
      125,
      140,
      139,
      182,
      182,
      152,
      136,
      152,
      136,
      153,
      136,
      139,
      111,
      136,
      139,
      111,
      140,
      92,
      137,
      138,
      140,
      152,
      138,
      139,
      153,
      74,
      149,
      92,
      139,
      107,
      122,
      152,
      140,
      179,
      166,
      182,
      140,
      227,
      122,
      197,
      138,
      153,
      136,
      167,
      152,
      152
  };

  localparam logic [7:0] CtxInitP[NumCtx] = '{
      153,
      185,
      107,
      139,
      126,
      197,
      185,
      201,
      149,
      154,
      139,
      154,
      154,
      154,
      152,
      110,
      122,
      140,
      198,
      168,
      79,
      153,
      111,
      149,
      107,
      154,
      154,
      125,
      110,
      94,
      110,
      95,
      79,
      125,
      111,
      110,
      78,
      110,
      111,
      111,
      95,
      94,
      108,
      123,
      108,
      125,
      110,
      94,
      110,
      95,
      79,
      125,
      111,
      110,
      78,
      110,
      111,
      111,
      95,
      94,
      108,
      123,
      108,
      121,
      140,
      61,
      154,
      155,
      154,
      139,
      153,
      139,
      123,
      123,
      63,
      153,
      166,
      183,
      140,
      136,
      153,
      154,
      166,
      183,
      140,
      136,
      153,
      154,
      166,
      183,
      140,
      136,
      153,
      154,
      170,
      153,
      123,
      123,
      107,
      121,
      107,
      121,
      167,
      151,
      183,
      140,
      151,
      183,
      140,
      154,
      196,
      196,
      167,
      154,
      152,
      167,
      182,
      182,
      134,
      149,
      136,
      153,
      121,
      136,
      137,
      169,
      194,
      166,
      167,
      154,
      167,
      137,
      182,
      107,
      167,
      91,
      122,
      107,
      167
  };

  // rangeTabLps by pStateIdx, four qRangeIdx values from bit 31 down
  localparam logic [31:0] RangeLps[64] = '{
      {8'd128, 8'd176, 8'd208, 8'd240},
      {8'd128, 8'd167, 8'd197, 8'd227},
      {8'd128, 8'd158, 8'd187, 8'd216},
      {8'd123, 8'd150, 8'd178, 8'd205},
      {8'd116, 8'd142, 8'd169, 8'd195},
      {8'd111, 8'd135, 8'd160, 8'd185},
      {8'd105, 8'd128, 8'd152, 8'd175},
      {8'd100, 8'd122, 8'd144, 8'd166},
      {8'd95, 8'd116, 8'd137, 8'd158},
      {8'd90, 8'd110, 8'd130, 8'd150},
      {8'd85, 8'd104, 8'd123, 8'd142},
      {8'd81, 8'd99, 8'd117, 8'd135},
      {8'd77, 8'd94, 8'd111, 8'd128},
      {8'd73, 8'd89, 8'd105, 8'd122},
      {8'd69, 8'd85, 8'd100, 8'd116},
      {8'd66, 8'd80, 8'd95, 8'd110},
      {8'd62, 8'd76, 8'd90, 8'd104},
      {8'd59, 8'd72, 8'd86, 8'd99},
      {8'd56, 8'd69, 8'd81, 8'd94},
      {8'd53, 8'd65, 8'd77, 8'd89},
      {8'd51, 8'd62, 8'd73, 8'd85},
      {8'd48, 8'd59, 8'd69, 8'd80},
      {8'd46, 8'd56, 8'd66, 8'd76},
      {8'd43, 8'd53, 8'd63, 8'd72},
      {8'd41, 8'd50, 8'd59, 8'd69},
      {8'd39, 8'd48, 8'd56, 8'd65},
      {8'd37, 8'd45, 8'd54, 8'd62},
      {8'd35, 8'd43, 8'd51, 8'd59},
      {8'd33, 8'd41, 8'd48, 8'd56},
      {8'd32, 8'd39, 8'd46, 8'd53},
      {8'd30, 8'd37, 8'd43, 8'd50},
      {8'd29, 8'd35, 8'd41, 8'd48},
      {8'd27, 8'd33, 8'd39, 8'd45},
      {8'd26, 8'd31, 8'd37, 8'd43},
      {8'd24, 8'd30, 8'd35, 8'd41},
      {8'd23, 8'd28, 8'd33, 8'd39},
      {8'd22, 8'd27, 8'd32, 8'd37},
      {8'd21, 8'd26, 8'd30, 8'd35},
      {8'd20, 8'd24, 8'd29, 8'd33},
      {8'd19, 8'd23, 8'd27, 8'd31},
      {8'd18, 8'd22, 8'd26, 8'd30},
      {8'd17, 8'd21, 8'd25, 8'd28},
      {8'd16, 8'd20, 8'd23, 8'd27},
      {8'd15, 8'd19, 8'd22, 8'd25},
      {8'd14, 8'd18, 8'd21, 8'd24},
      {8'd14, 8'd17, 8'd20, 8'd23},
      {8'd13, 8'd16, 8'd19, 8'd22},
      {8'd12, 8'd15, 8'd18, 8'd21},
      {8'd12, 8'd14, 8'd17, 8'd20},
      {8'd11, 8'd14, 8'd16, 8'd19},
      {8'd11, 8'd13, 8'd15, 8'd18},
      {8'd10, 8'd12, 8'd15, 8'd17},
      {8'd10, 8'd12, 8'd14, 8'd16},
      {8'd9, 8'd11, 8'd13, 8'd15},
      {8'd9, 8'd11, 8'd12, 8'd14},
      {8'd8, 8'd10, 8'd12, 8'd14},
      {8'd8, 8'd9, 8'd11, 8'd13},
      {8'd7, 8'd9, 8'd11, 8'd12},
      {8'd7, 8'd9, 8'd10, 8'd12},
      {8'd7, 8'd8, 8'd10, 8'd11},
      {8'd6, 8'd8, 8'd9, 8'd11},
      {8'd6, 8'd7, 8'd9, 8'd10},
      {8'd6, 8'd7, 8'd8, 8'd9},
      {8'd2, 8'd2, 8'd2, 8'd2}
  };

  localparam logic [5:0] TransLps[64] = '{
      0,
      0,
      1,
      2,
      2,
      4,
      4,
      5,
      6,
      7,
      8,
      9,
      9,
      11,
      11,
      12,
      13,
      13,
      15,
      15,
      16,
      16,
      18,
      18,
      19,
      19,
      21,
      21,
      22,
      22,
      23,
      24,
      24,
      25,
      26,
      26,
      27,
      27,
      28,
      29,
      29,
      30,
      30,
      30,
      31,
      32,
      32,
      33,
      33,
      33,
      34,
      34,
      35,
      35,
      35,
      36,
      36,
      36,
      37,
      37,
      37,
      38,
      38,
      63
  };

  // sigCtx of a 4x4 block by raster position
  localparam logic [3:0] SigCtx4x4[16] = '{0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8, 8};

  // Up-right diagonal scan of an n x n grid, entries y * 8 + x
  function automatic logic [63:0][5:0] diag_scan_n(input int n);
    logic [63:0][5:0] table_out;
    int unsigned i;
    table_out = '0;
    i = 0;
    for (int d = 0; d < 2 * n - 1; d++) begin
      for (int y = n - 1; y >= 0; y--) begin
        if (d - y >= 0 && d - y < n) begin
          table_out[i] = 6'((y << 3) + (d - y));
          i++;
        end
      end
    end
    return table_out;
  endfunction

  // Position y * 4 + x of scan position n inside a 4x4 sub-block
  function automatic logic [3:0] scan4_pos(input logic [1:0] scan_idx, input logic [3:0] n);
    logic [63:0][5:0] diag;
    diag = diag_scan_n(4);
    case (scan_idx)
      2'd1: return n;
      2'd2: return {n[1:0], n[3:2]};
      default: return {diag[n][4:3], diag[n][1:0]};
    endcase
  endfunction

  // Sub-block position y * 8 + x of sub-block scan index i for a grid of side 2^log2_side
  function automatic logic [5:0] sb_scan_pos(input logic [1:0] log2_side,
                                             input logic [1:0] scan_idx, input logic [5:0] i);
    logic [63:0][5:0] diag8;
    logic [63:0][5:0] diag4;
    diag8 = diag_scan_n(8);
    diag4 = diag_scan_n(4);
    case (log2_side)
      2'd0: return '0;
      2'd1: begin
        case (scan_idx)
          2'd1: return {2'b00, i[1], 2'b00, i[0]};
          2'd2: return {2'b00, i[0], 2'b00, i[1]};
          default:
          return (i[1:0] == 2'd0) ? 6'd0 : (i[1:0] == 2'd1) ? 6'd8 : (i[1:0] == 2'd2) ? 6'd1 : 6'd9;
        endcase
      end
      2'd2: return diag4[i[3:0]];
      default: return diag8[i];
    endcase
  endfunction

  // Intra scan selection
  function automatic logic [1:0] mode_scan(input logic [5:0] mode);
    if (mode >= 6'd6 && mode <= 6'd14) return 2'd2;
    if (mode >= 6'd22 && mode <= 6'd30) return 2'd1;
    return 2'd0;
  endfunction

  // Exp-Golomb string of order k, with an optional sign bin after it
  function automatic bin_str_t eg_string(input logic [16:0] value, input logic [1:0] k,
                                         input logic with_sign, input logic sign);
    bin_str_t s;
    logic [17:0] w;
    logic [4:0] msb;
    logic [4:0] ones;
    w   = 18'(value) + (18'd1 << k);
    msb = '0;
    for (int b = 0; b < 18; b++) begin
      if (w[b]) msb = 5'(b);
    end
    ones = msb - 5'(k);
    s.bits = ~({StrW{1'b1}} >> ones);
    s.bits = s.bits | (StrW'(w & 18'((18'd1 << msb) - 18'd1)) << (7'(StrW) - 7'(ones) - 7'd1 -
                                                                7'(msb)));
    s.len = StrLenW'(ones) + StrLenW'(1) + StrLenW'(msb);
    if (with_sign) begin
      s.bits = s.bits | (StrW'(sign) << (7'(StrW) - 7'd1 - 7'(s.len)));
      s.len  = s.len + StrLenW'(1);
    end
    return s;
  endfunction

  function automatic bin_str_t fixed_string(input logic [7:0] value, input logic [3:0] len);
    bin_str_t s;
    s.bits = StrW'(value) << (7'(StrW) - 7'(len));
    s.len  = StrLenW'(len);
    return s;
  endfunction

  // Unary string of n ones, closed by a zero when n is below its maximum
  function automatic bin_str_t unary_string(input logic [5:0] n, input logic [5:0] max);
    bin_str_t s;
    s.bits = ~({StrW{1'b1}} >> n);
    s.len  = (n < max) ? n + StrLenW'(1) : n;
    return s;
  endfunction

  // Callers pass int sums that always fit the context index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bin_cmd_t regular_bin(input int unsigned ctx, input logic bin);
    /* verilator lint_on UNUSEDSIGNAL */
    bin_cmd_t c;
    c = '0;
    c.kind = CmdRegular;
    c.ctx = CtxW'(ctx);
    c.bin = bin;
    return c;
  endfunction

  // Regular bin followed by the first group of a bypass string
  function automatic bin_cmd_t regular_pair(input bin_cmd_t regular, input bin_str_t str);
    bin_cmd_t c;
    logic [2:0] count;
    c = regular;
    count = (str.len > StrLenW'(4)) ? 3'd4 : 3'(str.len);
    c.count = count;
    c.bypass_value = 4'(str.bits[StrW-1-:4] >> (3'd4 - count));
    return c;
  endfunction

  // What is left of a bypass string after its first group
  function automatic bin_str_t string_rest(input bin_str_t str);
    bin_str_t rest;
    rest.bits = str.bits << 4;
    rest.len  = (str.len > StrLenW'(4)) ? str.len - StrLenW'(4) : '0;
    return rest;
  endfunction

endpackage
