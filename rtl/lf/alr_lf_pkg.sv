// Deblocking tables and internal records of alr_lf. The tables are the tC',
// beta' and QpC tables of the HEVC deblocking process, typed in from the
// published standard.
package alr_lf_pkg;

  import alr_pkg::*;

  // Work array geometry: the CTU with six luma (four chroma) samples of margin
  // above and to the left
  localparam int unsigned LumaMargin = 6;
  localparam int unsigned ChromaMargin = 4;
  localparam int unsigned LumaSpan = CtuSize + LumaMargin;
  localparam int unsigned ChromaSpan = CtuSize / 2 + ChromaMargin;

  // Line buffer word: 8 luma columns of 6 lines, 4 chroma columns of 4 lines
  // for Cb and Cr, the QpY of both 4-column halves of the word, and the SAO
  // parameters of the CTU in word 4n
  localparam int unsigned LineWords = MaxWidth / 8 + 1;
  localparam int unsigned LineAddrW = $clog2(LineWords);
  localparam int unsigned WordsPerCtu = 5;
  localparam int unsigned LumaLines = 6;
  localparam int unsigned ChromaLines = 4;

  typedef logic [PixW-1:0] pix_t;

  // Work store: words of four luma samples of one row, or of two Cb and two
  // Cr samples at one place, ten words a row. Luma words count from column -8
  // and chroma words from column -4. A CTU moves the column origin by eight
  // words, so the physical word is the logical one plus a base modulo 10.
  localparam int unsigned RowWords = 10;
  localparam int unsigned WordIdxW = $clog2(RowWords);
  localparam int unsigned RowPairs = RowWords / 2;
  localparam int unsigned LumaBanks = 16;
  localparam int unsigned ChromaBanks = 8;
  localparam int unsigned StoreDepth = 32;
  localparam int unsigned StoreAddrW = $clog2(StoreDepth);

  typedef pix_t [3:0] store_word_t;

  // Word address in its bank: five words of one parity for each band of rows
  function automatic logic [StoreAddrW-1:0] word_addr(
      input logic [2:0] band, input logic [WordIdxW-1:0] word, input logic [WordIdxW-1:0] base);
    logic [  WordIdxW:0] physical;
    logic [WordIdxW-1:0] pair;
    physical = {1'b0, word} + {1'b0, base};
    if (physical >= (WordIdxW + 1)'(RowWords)) begin
      physical = physical - (WordIdxW + 1)'(RowWords);
    end
    pair = WordIdxW'(physical >> 1);
    return StoreAddrW'({band, 2'b00}) + StoreAddrW'(band) + StoreAddrW'(pair);
  endfunction

  typedef struct packed {
    sao_param_t                       sao;
    qp_t                              qp_right;
    qp_t                              qp_left;
    pix_t [1:0][ChromaLines-1:0][3:0] chroma;
    pix_t [LumaLines-1:0][7:0]        luma;
  } line_word_t;

  // SAO statistics: per component 32 bands, then 4 categories of each edge
  // class at index 32 + 4 * class + category - 1
  localparam int unsigned SaoBands = 32;
  localparam int unsigned SaoCats = SaoBands + 16;
  localparam int unsigned SaoCountW = 11;
  localparam int unsigned SaoSumW = 22;
  localparam int unsigned SaoCostW = 40;

  typedef struct packed {
    logic [SaoCountW-1:0]      count;
    logic signed [SaoSumW-1:0] total;
  } sao_stat_t;

  typedef sao_stat_t [SaoCats-1:0] sao_comp_stat_t;

  // QpY of the 8x8 block at a block row and column of the CTU
  function automatic qp_t qp_at(input qp_t [15:0] qp_y, input logic [1:0] block_row,
                                input logic [1:0] block_col);
    return qp_y[{block_row, block_col}];
  endfunction

  function automatic logic [4:0] sao_band(input logic [PixW-1:0] value, input logic ten_bit);
    return 5'(value >> (ten_bit ? 5 : 3));
  endfunction

  // Edge category 0 to 4 of a sample against its two neighbours
  function automatic logic [2:0] edge_category(input logic [PixW-1:0] value,
                                               input logic [PixW-1:0] a, input logic [PixW-1:0] b);
    logic [1:0] above;
    logic [1:0] below;
    above = 2'(value > a) + 2'(value > b);
    below = 2'(value < a) + 2'(value < b);
    if (below == 2'd2) return 3'd1;
    if (below == 2'd1 && above == 2'd0) return 3'd2;
    if (above == 2'd1 && below == 2'd0) return 3'd3;
    if (above == 2'd2) return 3'd4;
    return 3'd0;
  endfunction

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
