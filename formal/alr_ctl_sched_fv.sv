// Proof harness of the slot scheduler at pictures of up to 3x2 CTUs
module alr_ctl_sched_fv
  import alr_pkg::*;
  import alr_ctl_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               soft_reset_i,
    input logic               clear_i,
    input logic               frame_start_i,
    input logic [CtuColW-1:0] ctu_cols_i,
    input logic [CtuRowW-1:0] ctu_rows_i,
    input logic [RowCntW-1:0] rows_ready_i,
    input logic               fetch_done_i,
    input logic               ime_done_i,
    input logic               intra_done_i,
    input logic               rc_done_i,
    input logic               md_done_i,
    input logic               lf_done_i,
    input logic               cabac_done_i
);

  localparam int unsigned MaxCols = 3;
  localparam int unsigned MaxRows = 2;

  logic                      slot_start;
  token_vec_t                tokens;
  logic                      tail_done;
  logic                      slot_len_valid;
  logic       [SlotLenW-1:0] slot_len;
  logic       [ CtuRowW-1:0] next_row;

  alr_ctl_sched u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .soft_reset_i    (soft_reset_i),
      .clear_i         (clear_i),
      .frame_start_i   (frame_start_i),
      .ctu_cols_i      (ctu_cols_i),
      .ctu_rows_i      (ctu_rows_i),
      .rows_ready_i    (rows_ready_i),
      .slot_start_o    (slot_start),
      .tokens_o        (tokens),
      .fetch_done_i    (fetch_done_i),
      .ime_done_i      (ime_done_i),
      .intra_done_i    (intra_done_i),
      .rc_done_i       (rc_done_i),
      .md_done_i       (md_done_i),
      .lf_done_i       (lf_done_i),
      .cabac_done_i    (cabac_done_i),
      .tail_done_o     (tail_done),
      .slot_len_valid_o(slot_len_valid),
      .slot_len_o      (slot_len),
      .next_row_o      (next_row)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Soft reset: alr_ctl pulses clear_i in the cycle after the soft reset edge,
  // and register writes are never back to back
  logic soft_reset_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_reset_prev_q <= 1'b0;
    end else begin
      soft_reset_prev_q <= soft_reset_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (clear_i == soft_reset_prev_q);
      assume (!(soft_reset_i && soft_reset_prev_q));
    end
  end

  // Environment state: a picture in flight and the done pulses of this slot
  logic       started_q;
  logic       frame_open_q;
  logic [6:0] done_seen_q;
  logic [6:0] done_vec;
  logic       stages_empty;

  assign done_vec = {
    cabac_done_i, lf_done_i, md_done_i, rc_done_i, intra_done_i, ime_done_i, fetch_done_i
  };
  assign stages_empty = !(tokens[0].valid || tokens[1].valid || tokens[2].valid || tokens[3].valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q    <= 1'b0;
      frame_open_q <= 1'b0;
      done_seen_q  <= '0;
    end else if (clear_i) begin
      started_q    <= 1'b0;
      frame_open_q <= 1'b0;
      done_seen_q  <= '0;
    end else begin
      if (slot_start) begin
        started_q <= 1'b1;
      end
      if (frame_start_i) begin
        frame_open_q <= 1'b1;
      end else if (tail_done) begin
        frame_open_q <= 1'b0;
      end
      done_seen_q <= slot_start ? '0 : (done_seen_q | done_vec);
    end
  end

  // Done pulses: once per unit and slot, after the pulse, only with a CTU
  always_comb begin
    if (rst_ni) begin
      assume ((done_vec & done_seen_q) == '0);
      if (slot_start || !started_q) assume (done_vec == '0);
      if (!tokens[0].valid) assume (!fetch_done_i);
      if (!tokens[1].valid) assume (!(ime_done_i || intra_done_i || rc_done_i));
      if (!tokens[2].valid) assume (!md_done_i);
      if (!tokens[3].valid) assume (!lf_done_i);
      if (!tokens[4].valid) assume (!cabac_done_i);

      // A picture starts only after the previous one has drained
      if (frame_start_i) begin
        assume (!frame_open_q && stages_empty && !clear_i);
        assume (ctu_cols_i != '0 && ctu_cols_i <= CtuColW'(MaxCols));
        assume (ctu_rows_i != '0 && ctu_rows_i <= CtuRowW'(MaxRows));
      end
    end
  end

endmodule
