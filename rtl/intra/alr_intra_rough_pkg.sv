// Rough intra search internals and the HEVC angle tables
package alr_intra_rough_pkg;

  localparam int unsigned SadW = 20;
  localparam int unsigned ModeW = 6;
  localparam int unsigned NumCoarse = 11;
  localparam int unsigned NumFine = 4;
  localparam int unsigned ModePlanar = 0;
  localparam int unsigned ModeDc = 1;

  // Engine geometry. A size code is log2 of the PU size minus 2, and one step
  // is one 32-sample line of the engine.
  localparam int unsigned Lanes = alr_pkg::CtuSize;
  localparam int unsigned NumSizes = 4;
  localparam int unsigned SizeW = 2;
  localparam int unsigned MaxSlots = Lanes / 4;
  localparam int unsigned StepW = 5;
  localparam int unsigned SlotW = 4;
  localparam int unsigned TopLen = 2 * Lanes;
  localparam int unsigned MainLen = 4 * Lanes;
  localparam int unsigned MainIndexW = 7;
  localparam int unsigned NumNbrRows = Lanes / 4 - 1;
  localparam int unsigned NumNbrRowSlots = Lanes / 4;
  localparam int unsigned NumNbrColumns = Lanes / 4;

  // Passes: the coarse pass of every size, then the fine pass of every size
  localparam int unsigned NumPasses = 2 * NumSizes;
  localparam int unsigned PassW = 3;

  typedef struct packed {
    logic                           active;
    logic                           last;
    logic                           coarse;
    logic [SizeW-1:0]               size;
    logic [MaxSlots-1:0]            valid;
    logic [MaxSlots-1:0][ModeW-1:0] mode;
    logic [StepW-1:0]               step;
  } ctl_t;

  // Largest PUs first, so the fine pass of a size never follows its own coarse pass
  function automatic logic [SizeW-1:0] pass_size(input logic [SizeW-1:0] pass);
    return SizeW'(NumSizes - 1) - pass;
  endfunction

  function automatic logic [2:0] log2_size(input logic [SizeW-1:0] size);
    return 3'(size) + 3'd2;
  endfunction

  function automatic logic [StepW-1:0] size_mask(input logic [SizeW-1:0] size);
    return StepW'((4 << size) - 1);
  endfunction

  function automatic logic [StepW-1:0] line_of(input logic [StepW-1:0] step,
                                               input logic [SizeW-1:0] size);
    return step & size_mask(size);
  endfunction

  typedef enum logic [1:0] {
    KindPlanar = 2'd0,
    KindDc = 2'd1,
    KindAngular = 2'd2
  } kind_e;

  typedef struct packed {
    logic [SadW-1:0]  cost;
    logic [ModeW-1:0] mode;
  } cand_t;

  // PUs in the top-right corner of a CTU in the last column of a refresh band:
  // 32x32, 16x16 raster 1, 8x8 raster 3, 4x4 raster 6 (PU 0 of the corner 8x8
  // CU, whose mode the chroma of N×N takes) and 4x4 raster 7
  localparam int unsigned NumEdgePus = 5;

  typedef enum logic [2:0] {
    EdgePu32 = 3'd0,
    EdgePu16 = 3'd1,
    EdgePu8 = 3'd2,
    EdgePu4Left = 3'd3,
    EdgePu4Right = 3'd4
  } edge_pu_e;

  typedef struct packed {
    logic [2:0][ModeW-1:0] mode;
    logic [SadW-1:0]       cost;
  } edge_list_t;

  function automatic edge_pu_e edge_pu_of(input int unsigned index);
    unique case (index)
      0: return EdgePu32;
      1: return EdgePu16;
      2: return EdgePu8;
      3: return EdgePu4Left;
      default: return EdgePu4Right;
    endcase
  endfunction

  // Modes that fill a restricted candidate list, in order
  function automatic logic [ModeW-1:0] fill_mode(input int unsigned index);
    unique case (index)
      0: return 6'd1;
      1: return 6'd26;
      default: return 6'd10;
    endcase
  endfunction

  function automatic logic [ModeW-1:0] coarse_mode(input logic [3:0] slot);
    unique case (slot)
      4'd0: return 6'd0;
      4'd1: return 6'd1;
      4'd2: return 6'd2;
      4'd3: return 6'd6;
      4'd4: return 6'd10;
      4'd5: return 6'd14;
      4'd6: return 6'd18;
      4'd7: return 6'd22;
      4'd8: return 6'd26;
      4'd9: return 6'd30;
      default: return 6'd34;
    endcase
  endfunction

  // intraPredAngle of modes 2 to 34
  function automatic logic signed [6:0] pred_angle(input logic [ModeW-1:0] mode);
    unique case (mode)
      6'd2, 6'd34: return 7'sd32;
      6'd3, 6'd33: return 7'sd26;
      6'd4, 6'd32: return 7'sd21;
      6'd5, 6'd31: return 7'sd17;
      6'd6, 6'd30: return 7'sd13;
      6'd7, 6'd29: return 7'sd9;
      6'd8, 6'd28: return 7'sd5;
      6'd9, 6'd27: return 7'sd2;
      6'd11, 6'd25: return -7'sd2;
      6'd12, 6'd24: return -7'sd5;
      6'd13, 6'd23: return -7'sd9;
      6'd14, 6'd22: return -7'sd13;
      6'd15, 6'd21: return -7'sd17;
      6'd16, 6'd20: return -7'sd21;
      6'd17, 6'd19: return -7'sd26;
      6'd18: return -7'sd32;
      default: return 7'sd0;
    endcase
  endfunction

  // Side index ((x * invAngle + 128) >> 8) for reference position -x, x = 1..32
  function automatic logic [6:0] projected_index(input int unsigned x,
                                                 input logic [ModeW-1:0] mode);
    int unsigned inv_angle;
    unique case (mode)
      6'd11, 6'd25: inv_angle = 4096;
      6'd12, 6'd24: inv_angle = 1638;
      6'd13, 6'd23: inv_angle = 910;
      6'd14, 6'd22: inv_angle = 630;
      6'd15, 6'd21: inv_angle = 482;
      6'd16, 6'd20: inv_angle = 390;
      6'd17, 6'd19: inv_angle = 315;
      default: inv_angle = 256;
    endcase
    return 7'((x * inv_angle + 128) >> 8);
  endfunction

endpackage
