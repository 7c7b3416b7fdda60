// Deblocking tables and internal records of alr_lf. The tables are the tC',
// beta' and QpC tables of the HEVC deblocking process, typed in from the
// published standard.
package alr_lf_pkg;

  import alr_pkg::*;

  // Work array geometry: the CTU with four luma (two chroma) samples of margin
  // above and to the left
  localparam int unsigned LumaSpan = 36;
  localparam int unsigned ChromaSpan = 18;

  // Line buffer word: 8 luma columns of 4 lines, 4 chroma columns of 2 lines
  // for Cb and Cr, and the QpY of both 4-column halves of the word
  localparam int unsigned LineWords = MaxWidth / 8 + 1;
  localparam int unsigned LineAddrW = $clog2(LineWords);
  localparam int unsigned WordsPerCtu = 5;

  typedef logic [PixW-1:0] pix_t;

  typedef struct packed {
    qp_t                  qp_right;
    qp_t                  qp_left;
    pix_t [1:0][1:0][3:0] chroma;
    pix_t [3:0][7:0]      luma;
  } line_word_t;

  // Edge operation: one segment of four luma lines or two chroma lines
  typedef struct packed {
    logic       horizontal;
    logic [1:0] edge_idx;
    logic [3:0] seg;
    logic       comp_cr;
  } edge_op_t;

  typedef pix_t [3:0][7:0] luma_blk_t;
  typedef pix_t [1:0][3:0] chroma_blk_t;

  // beta' by Q (0 to 51)
  function automatic logic [6:0] beta_prime(input logic [5:0] q);
    logic [6:0] value;
    if (q < 6'd16) begin
      value = 7'd0;
    end else if (q < 6'd29) begin
      value = 7'(q) - 7'd10;
    end else begin
      value = (7'(q) << 1) - 7'd38;
    end
    return value;
  endfunction

  // tC' by Q (0 to 53)
  function automatic logic [4:0] tc_prime(input logic [5:0] q);
    unique case (q)
      6'd18, 6'd19, 6'd20, 6'd21, 6'd22, 6'd23, 6'd24, 6'd25, 6'd26: return 5'd1;
      6'd27, 6'd28, 6'd29, 6'd30: return 5'd2;
      6'd31, 6'd32, 6'd33, 6'd34: return 5'd3;
      6'd35, 6'd36, 6'd37: return 5'd4;
      6'd38, 6'd39: return 5'd5;
      6'd40, 6'd41: return 5'd6;
      6'd42: return 5'd7;
      6'd43: return 5'd8;
      6'd44: return 5'd9;
      6'd45: return 5'd10;
      6'd46: return 5'd11;
      6'd47: return 5'd13;
      6'd48: return 5'd14;
      6'd49: return 5'd16;
      6'd50: return 5'd18;
      6'd51: return 5'd20;
      6'd52: return 5'd22;
      6'd53: return 5'd24;
      default: return 5'd0;
    endcase
  endfunction

  // QpC for 4:2:0 by qPi (qPi below 30 maps to itself, above 43 to qPi - 6)
  function automatic logic signed [7:0] chroma_qp(input logic signed [7:0] qpi);
    if (qpi < 8'sd30) begin
      return qpi;
    end else if (qpi > 8'sd43) begin
      return qpi - 8'sd6;
    end
    unique case (qpi)
      8'sd30: return 8'sd29;
      8'sd31: return 8'sd30;
      8'sd32: return 8'sd31;
      8'sd33: return 8'sd32;
      8'sd34, 8'sd35: return 8'sd33;
      8'sd36, 8'sd37: return 8'sd34;
      8'sd38, 8'sd39: return 8'sd35;
      8'sd40, 8'sd41: return 8'sd36;
      default: return 8'sd37;
    endcase
  endfunction

  function automatic logic [5:0] clip_q(input logic signed [8:0] value, input logic [5:0] max_q);
    if (value < 9'sd0) begin
      return 6'd0;
    end else if (value > 9'(max_q)) begin
      return max_q;
    end
    return value[5:0];
  endfunction

  function automatic logic signed [13:0] clip3(input logic signed [13:0] low,
                                               input logic signed [13:0] high,
                                               input logic signed [13:0] value);
    if (value < low) begin
      return low;
    end else if (value > high) begin
      return high;
    end
    return value;
  endfunction

  function automatic pix_t clip_pix(input logic signed [13:0] value, input logic ten_bit);
    logic signed [13:0] max_value;
    max_value = ten_bit ? 14'sd1023 : 14'sd255;
    if (value < 14'sd0) begin
      return '0;
    end else if (value > max_value) begin
      return pix_t'(max_value);
    end
    return pix_t'(value);
  endfunction

endpackage
