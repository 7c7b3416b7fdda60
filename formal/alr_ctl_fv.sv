// Bounded proof harness of the whole control unit, registers and credits included
module alr_ctl_fv
  import alr_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic      [AxilAddrW-1:0] s_axil_awaddr_i,
    input logic      [          2:0] s_axil_awprot_i,
    input logic                      s_axil_awvalid_i,
    input logic      [AxilDataW-1:0] s_axil_wdata_i,
    input logic      [          3:0] s_axil_wstrb_i,
    input logic                      s_axil_wvalid_i,
    input logic                      s_axil_bready_i,
    input logic      [AxilAddrW-1:0] s_axil_araddr_i,
    input logic      [          2:0] s_axil_arprot_i,
    input logic                      s_axil_arvalid_i,
    input logic                      s_axil_rready_i,
    input logic                      src_frame_start_i,
    input logic                      src_row_ready_i,
    input logic                      fetch_done_i,
    input logic                      ime_done_i,
    input logic                      intra_done_i,
    input logic                      rc_done_i,
    input logic                      md_done_i,
    input logic                      lf_done_i,
    input logic                      cabac_done_i,
    input logic                      wr_idle_i,
    input logic                      rd_err_i,
    input logic                      wr_err_i,
    input logic                      out_idle_i,
    input logic                      row_done_i,
    input logic                      ctu_bits_valid_i,
    input ctu_bits_t                 ctu_bits_i,
    input logic      [         31:0] ring_wrptr_i
);

  logic                       awready;
  logic                       wready;
  logic       [          1:0] bresp;
  logic                       bvalid;
  logic                       arready;
  logic       [AxilDataW-1:0] rdata;
  logic       [          1:0] rresp;
  logic                       rvalid;
  logic                       irq;
  logic                       clear;
  frame_cfg_t                 cfg;
  logic                       frame_start;
  logic                       slot_start;
  token_vec_t                 tokens;
  logic       [         31:0] ring_rdptr;

  alr_ctl u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axil_awaddr_i  (s_axil_awaddr_i),
      .s_axil_awprot_i  (s_axil_awprot_i),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (awready),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (wready),
      .s_axil_bresp_o   (bresp),
      .s_axil_bvalid_o  (bvalid),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_arprot_i  (s_axil_arprot_i),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (arready),
      .s_axil_rdata_o   (rdata),
      .s_axil_rresp_o   (rresp),
      .s_axil_rvalid_o  (rvalid),
      .s_axil_rready_i  (s_axil_rready_i),
      .src_frame_start_i(src_frame_start_i),
      .src_row_ready_i  (src_row_ready_i),
      .irq_o            (irq),
      .clear_o          (clear),
      .cfg_o            (cfg),
      .frame_start_o    (frame_start),
      .slot_start_o     (slot_start),
      .tokens_o         (tokens),
      .fetch_done_i     (fetch_done_i),
      .ime_done_i       (ime_done_i),
      .intra_done_i     (intra_done_i),
      .rc_done_i        (rc_done_i),
      .md_done_i        (md_done_i),
      .lf_done_i        (lf_done_i),
      .cabac_done_i     (cabac_done_i),
      .wr_idle_i        (wr_idle_i),
      .rd_err_i         (rd_err_i),
      .wr_err_i         (wr_err_i),
      .out_idle_i       (out_idle_i),
      .row_done_i       (row_done_i),
      .ctu_bits_valid_i (ctu_bits_valid_i),
      .ctu_bits_i       (ctu_bits_i),
      .ring_rdptr_o     (ring_rdptr),
      .ring_wrptr_i     (ring_wrptr_i)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Done pulses of this slot
  logic       started_q;
  logic [6:0] done_seen_q;
  logic [6:0] done_vec;

  assign done_vec = {
    cabac_done_i, lf_done_i, md_done_i, rc_done_i, intra_done_i, ime_done_i, fetch_done_i
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q   <= 1'b0;
      done_seen_q <= '0;
    end else if (clear) begin
      started_q   <= 1'b0;
      done_seen_q <= '0;
    end else begin
      if (slot_start) begin
        started_q <= 1'b1;
      end
      done_seen_q <= slot_start ? '0 : (done_seen_q | done_vec);
    end
  end

  // Done pulses follow the slot rules, and a unit in soft reset reports nothing
  always_comb begin
    if (rst_ni) begin
      assume ((done_vec & done_seen_q) == '0);
      if (slot_start || !started_q || clear) assume (done_vec == '0);
      if (!tokens[0].valid) assume (!fetch_done_i);
      if (!tokens[1].valid) assume (!(ime_done_i || intra_done_i || rc_done_i));
      if (!tokens[2].valid) assume (!md_done_i);
      if (!tokens[3].valid) assume (!lf_done_i);
      if (!tokens[4].valid) assume (!cabac_done_i);
    end
  end

endmodule
