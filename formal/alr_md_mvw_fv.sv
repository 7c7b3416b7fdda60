// Proof harness of the motion field writer, started only for a CTU inside the picture
module alr_md_mvw_fv
  import alr_pkg::*;
  import alr_md_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      clear_i,
    input logic                      start_i,
    input logic       [AxiAddrW-1:0] base_i,
    input logic       [        15:0] stride_i,
    input logic       [ PicDimW-1:0] pic_x_i,
    input logic       [ PicDimW-1:0] pic_y_i,
    input logic       [ PicDimW-1:0] width_i,
    input logic       [ PicDimW-1:0] height_i,
    input line_info_t [         3:0] corner_i,
    input logic                      req_ready_i,
    input logic                      beat_ready_i,
    input logic                      resp_valid_i,
    input logic                      resp_err_i
);

  logic         busy;
  logic         req_valid;
  mem_wr_req_t  req;
  logic         beat_valid;
  mem_wr_beat_t beat;

  alr_md_mvw u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .start_i     (start_i),
      .base_i      (base_i),
      .stride_i    (stride_i),
      .pic_x_i     (pic_x_i),
      .pic_y_i     (pic_y_i),
      .width_i     (width_i),
      .height_i    (height_i),
      .corner_i    (corner_i),
      .busy_o      (busy),
      .req_valid_o (req_valid),
      .req_ready_i (req_ready_i),
      .req_o       (req),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready_i),
      .beat_o      (beat),
      .resp_valid_i(resp_valid_i),
      .resp_err_i  (resp_err_i)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // alr_md starts the writer with the position of a CTU of the picture
  always_comb begin
    if (start_i) assume ((pic_x_i < width_i) && (pic_y_i < height_i));
  end

  // The writer skips a row without a request only for the second row, and then goes idle,
  // where a start loads the address again. So the address step of that skip is never seen.
  always_comb begin
    if (rst_ni) begin
      first_row_written : assert (!(busy && !u_dut.row_q && (u_dut.inside_q[0] == '0)));
    end
  end

endmodule
