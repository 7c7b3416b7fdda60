// Types, tables and constants of the interpolation and SATD engines

// Shared by alr_md, so not every constant is used by every build
/* verilator lint_off UNUSEDPARAM */
package alr_fme_pkg;

  import alr_pkg::*;

  // SATD core
  localparam int unsigned SatdLatency = 6;
  localparam int unsigned SatdW = 24;
  localparam int unsigned Satd4W = 20;
  localparam int unsigned DiffW = PixW + 1;

  typedef logic [63:0][PixW-1:0] blk8_t;

  // Interpolator: one ring B segment gives four rows of sixteen outputs
  localparam int unsigned StripW = 16;
  localparam int unsigned GroupRows = 4;
  localparam int unsigned SegW = RingBSegWidth;
  localparam int unsigned HoriW = 16;
  localparam int unsigned SeqW = 2;
  localparam int unsigned RobDepth = 4;
  localparam int unsigned UnitSamples = 8;
  localparam int unsigned AccUnits = 20;

  typedef logic [GroupRows-1:0][StripW-1:0][PixW-1:0] group_pix_t;
  typedef logic signed [GroupRows-1:0][StripW-1:0][HoriW-1:0] group_hori_t;

  typedef enum logic [1:0] {
    KindPred,
    KindSatd,
    KindNull
  } kind_e;

  // Sideband of one ring B segment on its way through the filters
  typedef struct packed {
    logic [SeqW-1:0] seq;
    kind_e           kind;
    logic            chroma;
    logic            second;
    logic            strip;
    logic            strips_two;
    logic [3:0]      group;
    logic            lag_two;
    logic [4:0]      strip_width;
    logic [5:0]      width;
    logic [5:0]      height;
    logic [2:0]      frac_x;
    logic [2:0]      frac_y;
    logic [3:0]      bit_depth;
    logic [4:0]      blk_x;
    logic [4:0]      blk_y;
    logic            tile8;
    logic            last_of_block;
    logic            last_of_cmd;
    logic            refine;
    logic [3:0]      point;
    logic            last_of_point;
    logic            center_in;
    mv_t             mv;
  } seg_tag_t;

  // Tag of a SATD tile pair; a refinement point outside the window is one
  // empty tile, so that every point leaves the cores in order
  typedef struct packed {
    logic            refine;
    logic [3:0]      point;
    logic            in_window;
    logic            last_of_point;
    logic            last_of_cmd;
    logic [SeqW-1:0] seq;
  } satd_tag_t;

  // Filter taps of a fraction; chroma taps sit in positions 0 to 3
  function automatic logic signed [7:0] tap(input logic chroma, input logic [2:0] frac,
                                            input int t);
    logic signed [7:0][7:0] taps;
    if (chroma) begin
      case (frac)
        3'd1: taps = {32'd0, -8'sd2, 8'sd10, 8'sd58, -8'sd2};
        3'd2: taps = {32'd0, -8'sd2, 8'sd16, 8'sd54, -8'sd4};
        3'd3: taps = {32'd0, -8'sd4, 8'sd28, 8'sd46, -8'sd6};
        3'd4: taps = {32'd0, -8'sd4, 8'sd36, 8'sd36, -8'sd4};
        3'd5: taps = {32'd0, -8'sd6, 8'sd46, 8'sd28, -8'sd4};
        3'd6: taps = {32'd0, -8'sd4, 8'sd54, 8'sd16, -8'sd2};
        3'd7: taps = {32'd0, -8'sd2, 8'sd58, 8'sd10, -8'sd2};
        default: taps = {32'd0, 8'sd0, 8'sd0, 8'sd64, 8'sd0};
      endcase
    end else begin
      case (frac[1:0])
        2'd1: taps = {8'sd0, 8'sd1, -8'sd5, 8'sd17, 8'sd58, -8'sd10, 8'sd4, -8'sd1};
        2'd2: taps = {-8'sd1, 8'sd4, -8'sd11, 8'sd40, 8'sd40, -8'sd11, 8'sd4, -8'sd1};
        2'd3: taps = {-8'sd1, 8'sd4, -8'sd10, 8'sd58, 8'sd17, -8'sd5, 8'sd1, 8'sd0};
        default: taps = {8'sd0, 8'sd0, 8'sd0, 8'sd0, 8'sd64, 8'sd0, 8'sd0, 8'sd0};
      endcase
    end
    return taps[t];
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
