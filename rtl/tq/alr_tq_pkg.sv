// Constants, tables and beat sideband of the transform engine
package alr_tq_pkg;

  import alr_pkg::CoefW;

  localparam int unsigned Lanes = 32;
  localparam int unsigned QpW = 7;
  localparam int unsigned DistW = 40;
  localparam int unsigned AbsSumW = 20;
  localparam int unsigned NumNzW = 11;

  // Sideband travelling with every beat. The qp is split into qp / 6 and qp
  // mod 6 when a block is admitted, which keeps the division off the paths
  // into the multipliers.
  typedef struct packed {
    logic [2:0] log2_size;
    logic [3:0] bit_depth;
    logic [3:0] qp_per;
    logic [2:0] qp_rem;
    logic       intra;
    logic       dst;
    logic       last;
  } tq_meta_t;

  typedef logic signed [Lanes-1:0][CoefW-1:0] lane_vec_t;

  // Magnitudes of the HEVC DCT basis at angle index m (cos(m*pi/64) scaled),
  // typed in from the published 32x32 matrix; the matrix is rebuilt from them.
  localparam logic [32:0][6:0] CosTable = {
    7'd0,
    7'd4,
    7'd9,
    7'd13,
    7'd18,
    7'd22,
    7'd25,
    7'd31,
    7'd36,
    7'd38,
    7'd43,
    7'd46,
    7'd50,
    7'd54,
    7'd57,
    7'd61,
    7'd64,
    7'd67,
    7'd70,
    7'd73,
    7'd75,
    7'd78,
    7'd80,
    7'd82,
    7'd83,
    7'd85,
    7'd87,
    7'd88,
    7'd89,
    7'd90,
    7'd90,
    7'd90,
    7'd64
  };

  typedef logic signed [31:0][31:0][7:0] matrix32_t;

  function automatic logic signed [7:0] dct_entry(input int k, input int n);
    int angle;
    angle = (k * (2 * n + 1)) % 128;
    if (k == 0) begin
      return 8'sd64;
    end else if (angle <= 32) begin
      return $signed({1'b0, CosTable[angle]});
    end else if (angle <= 64) begin
      return -$signed({1'b0, CosTable[64-angle]});
    end else if (angle <= 96) begin
      return -$signed({1'b0, CosTable[angle-64]});
    end else begin
      return $signed({1'b0, CosTable[128-angle]});
    end
  endfunction

  function automatic matrix32_t build_dct32();
    matrix32_t m;
    for (int k = 0; k < 32; k++) begin
      for (int n = 0; n < 32; n++) begin
        m[k][n] = dct_entry(k, n);
      end
    end
    return m;
  endfunction

  localparam matrix32_t Dct32 = build_dct32();

  // Entry [k][n] of the N-point DCT
  function automatic logic signed [7:0] dct_coef(input int size, input int k, input int n);
    return Dct32[k*(32/size)][n];
  endfunction

  // 4x4 DST of intra luma, rows are basis functions
  localparam logic signed [15:0][7:0] Dst4 = {
    -8'sd29,
    8'sd74,
    -8'sd84,
    8'sd55,
    8'sd55,
    -8'sd74,
    -8'sd29,
    8'sd84,
    -8'sd74,
    8'sd0,
    8'sd74,
    8'sd74,
    8'sd84,
    8'sd74,
    8'sd55,
    8'sd29
  };

  function automatic logic signed [7:0] dst_coef(input int k, input int n);
    return Dst4[4*k+n];
  endfunction

  // Quantizer and scaler tables, indexed by qp mod 6
  function automatic logic [14:0] quant_scale(input logic [2:0] rem);
    case (rem)
      3'd0: return 15'd26214;
      3'd1: return 15'd23302;
      3'd2: return 15'd20560;
      3'd3: return 15'd18396;
      3'd4: return 15'd16384;
      default: return 15'd14564;
    endcase
  endfunction

  function automatic logic [6:0] level_scale(input logic [2:0] rem);
    case (rem)
      3'd0: return 7'd40;
      3'd1: return 7'd45;
      3'd2: return 7'd51;
      3'd3: return 7'd57;
      3'd4: return 7'd64;
      default: return 7'd72;
    endcase
  endfunction

  // qp / 6 and qp mod 6 without a divider
  function automatic logic [3:0] qp_div6(input logic [QpW-1:0] qp);
    logic [3:0] quotient;
    quotient = '0;
    for (int i = 1; i <= 10; i++) begin
      if (qp >= QpW'(6 * i)) begin
        quotient = 4'(i);
      end
    end
    return quotient;
  endfunction

  function automatic logic [2:0] qp_mod6(input logic [QpW-1:0] qp);
    return 3'(qp - QpW'(qp_div6(qp) * 6));
  endfunction

  function automatic logic signed [CoefW-1:0] clip16(input logic signed [47:0] value);
    if (value > 48'sd32767) begin
      return 16'sh7fff;
    end else if (value < -48'sd32768) begin
      return 16'sh8000;
    end
    return value[CoefW-1:0];
  endfunction

  function automatic int unsigned beats_of(input logic [2:0] log2_size);
    return (log2_size <= 3'd2) ? 1 : (1 << (2 * log2_size)) >> 5;
  endfunction

  // Sideband of a beat from its command
  function automatic tq_meta_t meta_of(input logic [2:0] log2_size, input logic [3:0] bit_depth,
                                       input logic [QpW-1:0] qp, input logic intra, input logic dst,
                                       input logic last);
    tq_meta_t meta;
    meta.log2_size = log2_size;
    meta.bit_depth = bit_depth;
    meta.qp_per    = qp_div6(qp);
    meta.qp_rem    = qp_mod6(qp);
    meta.intra     = intra;
    meta.dst       = dst;
    meta.last      = last;
    return meta;
  endfunction

endpackage
