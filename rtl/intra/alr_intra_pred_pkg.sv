// Tables and the prepared context of the intra prediction engine
package alr_intra_pred_pkg;

  import alr_pkg::*;

  localparam int unsigned NbrCorner = 64;
  localparam int unsigned RefLow = 32;
  localparam int unsigned RefLen = 97;

  // The beat generator reads the neighbours from bottom_left (NbrCorner - 33) to top_right
  // (NbrCorner + 33) of a 32x32 block, and the context holds only these
  localparam int unsigned SideLow = NbrCorner - CtuSize - 1;
  localparam int unsigned SideLen = 2 * CtuSize + 3;
  localparam int unsigned SideCorner = NbrCorner - SideLow;

  // intraPredAngle of modes 2 to 34, typed in from HEVC
  localparam logic signed [32:0][6:0] PredAngle = {
    7'sd32,
    7'sd26,
    7'sd21,
    7'sd17,
    7'sd13,
    7'sd9,
    7'sd5,
    7'sd2,
    7'sd0,
    -7'sd2,
    -7'sd5,
    -7'sd9,
    -7'sd13,
    -7'sd17,
    -7'sd21,
    -7'sd26,
    -7'sd32,
    -7'sd26,
    -7'sd21,
    -7'sd17,
    -7'sd13,
    -7'sd9,
    -7'sd5,
    -7'sd2,
    7'sd0,
    7'sd2,
    7'sd5,
    7'sd9,
    7'sd13,
    7'sd17,
    7'sd21,
    7'sd26,
    7'sd32
  };

  function automatic logic signed [6:0] pred_angle(input logic [5:0] mode);
    return (mode < 6'd2 || mode > 6'd34) ? 7'sd0 : PredAngle[5'(mode-6'd2)];
  endfunction

  // invAngle of modes 11 to 25 (negative angles)
  function automatic logic signed [13:0] inv_angle(input logic [5:0] mode);
    case (mode)
      6'd11, 6'd25: return -14'sd4096;
      6'd12, 6'd24: return -14'sd1638;
      6'd13, 6'd23: return -14'sd910;
      6'd14, 6'd22: return -14'sd630;
      6'd15, 6'd21: return -14'sd482;
      6'd16, 6'd20: return -14'sd390;
      6'd17, 6'd19: return -14'sd315;
      6'd18: return -14'sd256;
      default: return 14'sd0;
    endcase
  endfunction

  typedef logic [IntraNbrLen-1:0][PixW-1:0] nbr_vec_t;
  typedef logic [SideLen-1:0][PixW-1:0] side_vec_t;
  typedef logic [RefLen-1:0][PixW-1:0] ref_vec_t;

  // Everything the beat generator needs of one command
  typedef struct packed {
    logic            comp_luma;
    logic [2:0]      log2_size;
    logic [5:0]      mode;
    logic [3:0]      bit_depth;
    logic [PixW-1:0] dc;
    side_vec_t       side;
    ref_vec_t        main;
  } ipred_ctx_t;

endpackage
