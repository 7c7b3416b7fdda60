// alr_md_mvw as alr_md drives it: a start only for a CTU whose top-left sample lies inside
// the picture, and the request and beat payloads counted only while valid
module alr_md_mvw_placed
  import alr_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          clear_i,
    input  logic          start_i,
    input  logic [  39:0] base_i,
    input  logic [  15:0] stride_i,
    input  logic [  10:0] pic_x_i,
    input  logic [  10:0] pic_y_i,
    input  logic [  10:0] width_i,
    input  logic [  10:0] height_i,
    input  logic [ 135:0] corner_i,
    output logic          busy_o,
    output logic          req_valid_o,
    input  logic          req_ready_i,
    output logic [  43:0] req_o,
    output logic          beat_valid_o,
    input  logic          beat_ready_i,
    output logic [ 144:0] beat_o,
    input  logic          resp_valid_i,
    input  logic          resp_err_i
);

  logic [ 43:0] req;
  logic [144:0] beat;
  logic         start;

  assign start = start_i && (pic_x_i < width_i) && (pic_y_i < height_i);

  alr_md_mvw u_mvw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .start_i     (start),
      .base_i      (base_i),
      .stride_i    (stride_i),
      .pic_x_i     (pic_x_i),
      .pic_y_i     (pic_y_i),
      .width_i     (width_i),
      .height_i    (height_i),
      .corner_i    (corner_i),
      .busy_o      (busy_o),
      .req_valid_o (req_valid_o),
      .req_ready_i (req_ready_i),
      .req_o       (req),
      .beat_valid_o(beat_valid_o),
      .beat_ready_i(beat_ready_i),
      .beat_o      (beat),
      .resp_valid_i(resp_valid_i),
      .resp_err_i  (resp_err_i)
  );

  assign req_o  = req_valid_o ? req : '0;
  assign beat_o = beat_valid_o ? beat : '0;

endmodule
