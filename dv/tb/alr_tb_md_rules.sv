// Rules of alr_md's own sequencing that the proofs about mutants M16 and M23 assume, and the
// property of formal-mvw-skip
`include "alr_assert.svh"

module alr_tb_mvw_rules
  import alr_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               start_i,
    input logic [PicDimW-1:0] pic_x_i,
    input logic [PicDimW-1:0] pic_y_i,
    input logic [PicDimW-1:0] width_i,
    input logic [PicDimW-1:0] height_i,
    input logic               busy_i,
    input logic               row_i,
    input logic [        1:0] first_row_inside_i
);

  `ALR_ASSERT(mvw_start_placed, start_i |-> pic_x_i < width_i && pic_y_i < height_i)

  // The property of the proof formal-mvw-skip
  `ALR_ASSERT(mvw_first_row_written, !(busy_i && !row_i && first_row_inside_i == '0))

endmodule

module alr_tb_decide_rules
  import alr_md_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      clear_i,
    input md_state_e state_i
);

  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= 1'b0;
    else if (state_i == SCuStart && !clear_i) started_q <= 1'b1;
  end

  `ALR_ASSERT(decide_cu_started, started_q || state_i inside {SIdle, SPrep, SWalk, SCuStart,
                                                              SCtuEnd, SCtuWait})

endmodule

bind alr_md_mvw alr_tb_mvw_rules u_tb_rules (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .start_i (start_i),
    .pic_x_i (pic_x_i),
    .pic_y_i (pic_y_i),
    .width_i (width_i),
    .height_i(height_i),
    .busy_i  (busy_o),
    .row_i   (row_q),
    .first_row_inside_i(inside_q[0])
);

bind alr_md_decide alr_tb_decide_rules u_tb_rules (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(clear_i),
    .state_i(state_i)
);
