// alr_md_mvw as its consumers see it: request and beat payloads count only while valid. With
// Quiet set, a start comes only while idle and there is no clear and no error response.
module alr_md_mvw_seen
  import alr_pkg::*;
#(
    parameter bit Quiet = 1'b0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                start_i,
    input  logic [        39:0] base_i,
    input  logic [        15:0] stride_i,
    input  logic [        10:0] pic_x_i,
    input  logic [        10:0] pic_y_i,
    input  logic [        10:0] width_i,
    input  logic [        10:0] height_i,
    input  logic [       135:0] corner_i,
    output logic                busy_o,
    output logic                req_valid_o,
    input  logic                req_ready_i,
    output logic [        43:0] req_o,
    output logic                beat_valid_o,
    input  logic                beat_ready_i,
    output logic [       144:0] beat_o,
    input  logic                resp_valid_i,
    input  logic                resp_err_i
);

  logic [ 43:0] req;
  logic [144:0] beat;
  logic         start;
  logic         clear;
  logic         resp_err;

  assign start    = Quiet ? start_i && !busy_o : start_i;
  assign clear    = Quiet ? 1'b0 : clear_i;
  assign resp_err = Quiet ? 1'b0 : resp_err_i;

  alr_md_mvw u_mvw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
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
      .resp_err_i  (resp_err)
  );

  assign req_o  = req_valid_o ? req : '0;
  assign beat_o = beat_valid_o ? beat : '0;

endmodule
