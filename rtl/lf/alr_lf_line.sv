// Line buffer of alr_lf: one word per eight luma columns of the picture,
// offset by four columns, holding the bottom lines, QpY and SAO parameters of
// the CTU row above. A CTU reads words 4n to 4n + 4 during its load and
// writes words 4n to 4n + 3 (and 4n + 4 at the end of a row) after its SAO
// choice.
module alr_lf_line
  import alr_pkg::*;
  import alr_lf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // CTU and word count
    input logic               load_i,
    input logic               write_i,
    input logic [CtuColW-1:0] ctu_x_i,
    input logic               row_last_i,
    input logic [        2:0] word_i,

    // Write data
    input  pix_t       [LumaLines-1:0][            7:0]      luma_i,
    input  pix_t       [          1:0][ChromaLines-1:0][3:0] chroma_i,
    input  sao_param_t                                       sao_i,
    input  qp_t        [         15:0]                       qp_y_i,
    input  qp_t                                              left_qp_i,
    output logic                                             wr_issue_o,

    // Read data, one cycle after the word is read
    output logic             rd_valid_o,
    output logic       [2:0] rd_word_o,
    output line_word_t       rdata_o
);

  logic                       rd_issue;
  logic                       en;
  logic       [LineAddrW-1:0] addr;
  line_word_t                 wdata;

  assign rd_issue = load_i && (word_i < 3'(WordsPerCtu));
  assign wr_issue_o = write_i && (word_i < (row_last_i ? 3'd5 : 3'd4));
  assign en = rd_issue || wr_issue_o;
  assign addr = LineAddrW'({ctu_x_i, 2'b00}) + LineAddrW'(word_i);

  alr_ram_sp #(
      .Width($bits(line_word_t)),
      .Depth(LineWords)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en),
      .we_i   (wr_issue_o),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_o <= 1'b0;
      rd_word_o  <= '0;
    end else begin
      rd_valid_o <= rd_issue && !clear_i;
      rd_word_o  <= word_i;
    end
  end

  // Words for the row below: lines 26 to 31 of this CTU and the QpY of the
  // bottom blocks
  always_comb begin
    wdata = '0;
    wdata.luma = luma_i;
    wdata.chroma = chroma_i;
    wdata.sao = (word_i == '0) ? sao_i : '0;
    for (int k = 0; k < WordsPerCtu; k++) begin
      if (word_i == 3'(k)) begin
        wdata.qp_left  = (k == 0) ? left_qp_i : qp_at(qp_y_i, 2'd3, 2'((k + 3) % 4));
        wdata.qp_right = qp_at(qp_y_i, 2'd3, 2'(k % 4));
      end
    end
  end

endmodule
