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

  // Reference areas: ring B segments of four rows, stored in pairs so that
  // one read gives eight rows
  localparam int unsigned GroupRows = 4;
  localparam int unsigned SegW = RingBSegWidth;
  localparam int unsigned WindowRows = 16;
  localparam int unsigned SelSize = 15;
  localparam int unsigned BlkSize = 8;
  localparam int unsigned StripW = 16;
  localparam int unsigned HoriW = 16;
  localparam int unsigned SeqW = 3;
  localparam int unsigned RobDepth = 8;
  localparam int unsigned PairW = 3;
  localparam int unsigned Slots = 4;
  localparam int unsigned SlotW = 2;
  localparam int unsigned AreaAddrW = SlotW + 1 + PairW;
  localparam int unsigned AreaDepth = 1 << AreaAddrW;
  localparam int unsigned LoadCntW = 5;
  localparam int unsigned PointW = 4;
  localparam int unsigned CenterPoint = 4;

  typedef logic [GroupRows-1:0][SegW-1:0][PixW-1:0] group_t;
  typedef logic [1:0][GroupRows-1:0][SegW-1:0][PixW-1:0] pair_t;
  typedef logic [BlkSize-1:0][BlkSize-1:0][PixW-1:0] blk_pix_t;

  typedef enum logic [1:0] {
    KindPred,
    KindSatd,
    KindNull
  } kind_e;

  // Fractions of one point and its whole-sample offset inside the area
  typedef struct packed {
    logic [2:0] fx;
    logic [2:0] fy;
    logic       ox;
    logic       oy;
  } point_t;

  // A decoded command. Luma areas are one or two 24-column segment columns
  // wide, chroma areas one column per plane. Sizes are in the plane's samples.
  typedef struct packed {
    logic [SeqW-1:0]           seq;
    kind_e                     kind;
    logic                      refine;
    logic                      chroma;
    logic                      two_cols;
    logic [3:0]                groups;
    logic [WinCoordW-1:0]      origin_x;
    logic [WinCoordW-1:0]      origin_y;
    logic [4:0]                blk_x;
    logic [4:0]                blk_y;
    logic [5:0]                width;
    logic [5:0]                height;
    logic [5:0]                area_w;
    logic [5:0]                area_h;
    logic                      tile8;
    logic [3:0]                bit_depth;
    logic [RefinePoints-1:0]   in_mask;
    point_t [RefinePoints-1:0] points;
  } cmd_desc_t;

  // One 8x8 block on its way through the filters
  typedef struct packed {
    logic [SeqW-1:0]   seq;
    kind_e             kind;
    logic              chroma;
    logic [PointW-1:0] point;
    point_t            frac;
    logic [3:0]        bit_depth;
    logic [1:0]        bx;
    logic [1:0]        by;
    logic [4:0]        blk_x;
    logic [4:0]        blk_y;
    logic [5:0]        width;
    logic [5:0]        height;
    logic [5:0]        area_w;
    logic [5:0]        area_h;
    logic              tile8;
    logic              last_of_band;
    logic              last_of_cmd;
  } blk_tag_t;

  // Tag of a block in the SATD core
  typedef struct packed {
    logic [PointW-1:0] point;
    logic              last_of_cmd;
    logic [SeqW-1:0]   seq;
  } satd_tag_t;

  // Taps are held as radix-4 digits, one-hot from -2 to +2, so that a
  // product needs no recoding behind the register that fans out to it.
  localparam int unsigned FilterTaps = 8;
  localparam int unsigned TapDigits = 4;

  typedef logic signed [FilterTaps-1:0][7:0] tap_set_t;

  typedef struct packed {
    logic minus_two;
    logic minus_one;
    logic plus_two;
    logic plus_one;
  } tap_digit_t;

  typedef tap_digit_t [TapDigits-1:0] tap_code_t;
  typedef tap_code_t [FilterTaps-1:0] tap_codes_t;

  // Filter taps of a fraction; chroma taps sit in positions 0 to 3
  function automatic tap_set_t tap_set(input logic chroma, input logic [2:0] frac);
    tap_set_t taps;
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
    return taps;
  endfunction

  function automatic tap_codes_t tap_codes(input logic chroma, input logic [2:0] frac);
    tap_set_t   taps;
    tap_codes_t codes;
    taps = tap_set(chroma, frac);
    for (int t = 0; t < int'(FilterTaps); t++) begin
      logic [8:0] padded;
      padded = {taps[t], 1'b0};
      for (int d = 0; d < int'(TapDigits); d++) begin
        logic [2:0] bits;
        bits = padded[2*d+:3];
        codes[t][d].plus_one = bits == 3'b001 || bits == 3'b010;
        codes[t][d].plus_two = bits == 3'b011;
        codes[t][d].minus_one = bits == 3'b101 || bits == 3'b110;
        codes[t][d].minus_two = bits == 3'b100;
      end
    end
    return codes;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
