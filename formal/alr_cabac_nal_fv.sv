// Proof harness of the NAL writer with free header bytes and coder runs
module alr_cabac_nal_fv
  import alr_cabac_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input logic       hdr_valid_i,
    input nal_byte_t  hdr_i,
    input logic       evt_valid_i,
    input coder_evt_t evt_i,
    input logic       word_ready_i
);

  logic      hdr_ready;
  logic      evt_ready;
  logic      word_valid;
  out_word_t word;
  logic      idle;

  alr_cabac_nal u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .hdr_valid_i (hdr_valid_i),
      .hdr_ready_o (hdr_ready),
      .hdr_i       (hdr_i),
      .evt_valid_i (evt_valid_i),
      .evt_ready_o (evt_ready),
      .evt_i       (evt_i),
      .word_valid_o(word_valid),
      .word_ready_i(word_ready_i),
      .word_o      (word),
      .idle_o      (idle)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Position of the next header byte in its NAL unit
  logic [2:0] hdr_pos_q;
  logic       hdr_take;

  assign hdr_take = hdr_valid_i && hdr_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_pos_q <= '0;
    end else if (clear_i) begin
      hdr_pos_q <= '0;
    end else if (hdr_take) begin
      if (hdr_i.nal_last || hdr_i.to_cabac) begin
        hdr_pos_q <= '0;
      end else if (hdr_pos_q != 3'd6) begin
        hdr_pos_q <= hdr_pos_q + 3'd1;
      end
    end
  end

  // Header bytes as the header writer sends them: the four-byte start code and
  // the two NAL header bytes bypass emulation prevention, the rest never does,
  // and the second NAL header byte holds nuh_temporal_id_plus1, which is never zero
  always_comb begin
    if (rst_ni && hdr_valid_i) begin
      if (hdr_pos_q < 3'd6) begin
        assume (hdr_i.no_ep && !hdr_i.nal_last && !hdr_i.to_cabac);
      end else begin
        assume (!hdr_i.no_ep && !(hdr_i.nal_last && hdr_i.to_cabac));
      end
      if (hdr_pos_q < 3'd3) assume (hdr_i.value == 8'h00);
      if (hdr_pos_q == 3'd3) assume (hdr_i.value == 8'h01);
      if (hdr_pos_q == 3'd5) assume (hdr_i.value != 8'h00);
    end
  end

  // Both inputs hold while they wait
  logic       hdr_wait_q;
  logic       evt_wait_q;
  nal_byte_t  hdr_prev_q;
  coder_evt_t evt_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_wait_q <= 1'b0;
      evt_wait_q <= 1'b0;
      hdr_prev_q <= '0;
      evt_prev_q <= '0;
    end else begin
      hdr_wait_q <= hdr_valid_i && !hdr_ready && !clear_i;
      evt_wait_q <= evt_valid_i && !evt_ready && !clear_i;
      hdr_prev_q <= hdr_i;
      evt_prev_q <= evt_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (hdr_wait_q) assume (hdr_valid_i && hdr_i == hdr_prev_q);
      if (evt_wait_q) assume (evt_valid_i && evt_i == evt_prev_q);
    end
  end

endmodule
