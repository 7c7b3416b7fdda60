// Integer search internals
package alr_ime_pkg;

  // Sample and cost widths
  localparam int unsigned AbsW = 10;
  localparam int unsigned Sad4W = 12;
  localparam int unsigned SadW = 18;
  localparam int unsigned MvCostW = 19;
  localparam int unsigned CostW = 20;
  localparam int unsigned JW = 24;
  localparam int unsigned BitsW = 7;

  // Search geometry
  localparam int unsigned ArrayCols = 33;
  localparam int unsigned ArrayRows = 32;
  localparam int unsigned NumColumns = 65;
  localparam int unsigned WinOffsetX = 36;
  localparam int unsigned WinOffsetY = 20;
  localparam int unsigned Blocks = 8;

  // PUs of one CU, in the order of the PartMode list
  localparam int unsigned Pus8 = 5;
  localparam int unsigned Pus16 = 13;
  localparam int unsigned NumParts = 7;

  typedef enum logic [3:0] {
    Pu2Nx2N = 4'd0,
    Pu2NxNTop = 4'd1,
    Pu2NxNBottom = 4'd2,
    PuNx2NLeft = 4'd3,
    PuNx2NRight = 4'd4,
    PuUpTop = 4'd5,
    PuUpBottom = 4'd6,
    PuDownTop = 4'd7,
    PuDownBottom = 4'd8,
    PuLeftLeft = 4'd9,
    PuLeftRight = 4'd10,
    PuRightLeft = 4'd11,
    PuRightRight = 4'd12
  } pu_e;

  // Array step applied when ring data lands
  typedef enum logic [1:0] {
    StepNone = 2'd0,
    StepDown = 2'd1,
    StepUp   = 2'd2,
    StepTurn = 2'd3
  } step_e;

  // Search point: dx in -32..32, dy in -16..16
  typedef struct packed {
    logic signed [6:0] dx;
    logic signed [5:0] dy;
  } point_t;

  typedef struct packed {
    logic [CostW-1:0] cost;
    point_t           point;
  } best_t;

  // mvd bits of one quarter-sample component: 1 for zero, else 3 + 2*floor(log2|v|)
  function automatic logic [BitsW-1:0] mvd_bits(input logic signed [16:0] value);
    logic [16:0] magnitude;
    logic [BitsW-1:0] bits;
    magnitude = value[16] ? 17'(-value) : 17'(value);
    bits = 7'd1;
    for (int i = 0; i < 17; i++) begin
      if (magnitude[i]) begin
        bits = BitsW'(3 + 2 * i);
      end
    end
    return bits;
  endfunction

endpackage
