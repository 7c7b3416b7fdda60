// Source frame and row-credit tracking. At most two source frames are open:
// the one bound to the picture in flight and one unbound, or two unbound. A
// picture binds the newest unbound frame and drops the older ones, row pulses
// credit the newest open frame, and a third frame start drops the oldest
// unbound frame with an overrun.
`include "alr_assert.svh"

module alr_ctl_credit
  import alr_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic src_frame_start_i,
    input logic src_row_ready_i,

    // Picture start and drain
    input logic bind_i,
    input logic drop_i,
    input logic release_i,

    output logic               can_bind_o,
    output logic [RowCntW-1:0] bound_rows_o,
    output logic [SrcSeqW-1:0] seq_o,
    output logic [SrcSeqW-1:0] bound_seq_o,
    output logic [        1:0] open_o,
    output logic               overrun_o
);

  typedef struct packed {
    logic [RowCntW-1:0] rows;
    logic [SrcSeqW-1:0] seq;
  } frame_t;

  // Bound frame, and unbound frames oldest first
  logic                 bound_q;
  logic                 bound_newest_q;
  frame_t               bound_frame_q;
  logic   [        1:0] free_cnt_q;
  frame_t [        1:0] free_q;
  logic   [SrcSeqW-1:0] seq_q;
  logic   [SrcSeqW-1:0] bound_seq_q;
  logic                 overrun_q;

  logic                 bound_d;
  logic                 bound_newest_d;
  frame_t               bound_frame_d;
  logic   [        1:0] free_cnt_d;
  frame_t [        1:0] free_d;
  logic   [SrcSeqW-1:0] seq_d;
  logic   [SrcSeqW-1:0] bound_seq_d;
  logic                 overrun_d;

  function automatic logic [RowCntW-1:0] add_credit(input logic [RowCntW-1:0] rows);
    return (&rows) ? rows : rows + 1'b1;
  endfunction

  // Events in order: bind, release, row pulse, frame start
  always_comb begin
    bound_d = bound_q;
    bound_newest_d = bound_newest_q;
    bound_frame_d = bound_frame_q;
    free_cnt_d = free_cnt_q;
    free_d = free_q;
    seq_d = seq_q;
    bound_seq_d = bound_seq_q;
    overrun_d = 1'b0;

    if (bind_i && free_cnt_q != 2'd0) begin
      bound_d = 1'b1;
      bound_newest_d = 1'b1;
      bound_frame_d = (free_cnt_q == 2'd2) ? free_q[1] : free_q[0];
      bound_seq_d = bound_frame_d.seq;
      free_cnt_d = 2'd0;
    end else if (drop_i) begin
      free_cnt_d = 2'd0;
    end

    if (release_i) begin
      bound_d = 1'b0;
      bound_newest_d = 1'b0;
    end

    if (src_row_ready_i) begin
      if (free_cnt_d == 2'd2) begin
        free_d[1].rows = add_credit(free_d[1].rows);
      end else if (free_cnt_d == 2'd1) begin
        free_d[0].rows = add_credit(free_d[0].rows);
      end else if (bound_d && bound_newest_d) begin
        bound_frame_d.rows = add_credit(bound_frame_d.rows);
      end
    end

    if (src_frame_start_i) begin
      seq_d = seq_q + 1'b1;
      bound_newest_d = 1'b0;
      if ({1'b0, bound_d} + free_cnt_d == 2'd2) begin
        overrun_d = 1'b1;
        if (free_cnt_d == 2'd2) begin
          free_d[0] = free_d[1];
          free_d[1] = '{rows: '0, seq: seq_d};
        end else begin
          free_d[0] = '{rows: '0, seq: seq_d};
        end
      end else begin
        if (free_cnt_d == 2'd0) begin
          free_d[0] = '{rows: '0, seq: seq_d};
        end else begin
          free_d[1] = '{rows: '0, seq: seq_d};
        end
        free_cnt_d = free_cnt_d + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= 1'b0;
      bound_newest_q <= 1'b0;
      bound_frame_q <= '0;
      free_cnt_q <= '0;
      free_q <= '0;
      seq_q <= '0;
      bound_seq_q <= '0;
      overrun_q <= 1'b0;
    end else if (clear_i) begin
      bound_q <= 1'b0;
      bound_newest_q <= 1'b0;
      bound_frame_q <= '0;
      free_cnt_q <= '0;
      free_q <= '0;
      seq_q <= '0;
      bound_seq_q <= '0;
      overrun_q <= 1'b0;
    end else begin
      bound_q <= bound_d;
      bound_newest_q <= bound_newest_d;
      bound_frame_q <= bound_frame_d;
      free_cnt_q <= free_cnt_d;
      free_q <= free_d;
      seq_q <= seq_d;
      bound_seq_q <= bound_seq_d;
      overrun_q <= overrun_d;
    end
  end

  assign can_bind_o = (free_cnt_q != 2'd0);
  assign bound_rows_o = bound_q ? bound_frame_q.rows : '0;
  assign seq_o = seq_q;
  assign bound_seq_o = bound_seq_q;
  assign open_o = {1'b0, bound_q} + free_cnt_q;
  assign overrun_o = overrun_q;

  `ALR_ASSERT(credit_open_limit, ({1'b0, bound_q} + free_cnt_q) <= 2'd2)
  `ALR_ASSERT(credit_bind_needs_frame, bind_i |-> free_cnt_q != 2'd0)
  `ALR_ASSERT(credit_no_bind_twice, bind_i |-> !bound_q || release_i)
  `ALR_ASSERT(credit_bind_drop_exclusive, !(bind_i && drop_i))
  `ALR_COVER(credit_overrun, overrun_q)
  `ALR_COVER(credit_bind_drops_older, bind_i && free_cnt_q == 2'd2)
  `ALR_COVER(credit_row_and_start, src_row_ready_i && src_frame_start_i && free_cnt_q != 2'd0)

endmodule
