// AXI4-Lite slave front end. Write address and data are each held in a
// one-entry buffer, so they may arrive in either order, and the register write
// happens in the cycle both are present and no response is waiting. Reads are
// answered from the register file two cycles after the address is taken.
`include "alr_assert.svh"

module alr_ctl_axil
  import alr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [AxilDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    input  logic [AxilAddrW-1:0] s_axil_araddr_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [AxilDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

    // Register file side
    output logic                 reg_wr_o,
    output logic [AxilAddrW-1:0] reg_wr_addr_o,
    output logic [AxilDataW-1:0] reg_wr_data_o,
    output logic [          3:0] reg_wr_strb_o,
    input  logic                 reg_wr_err_i,
    output logic [AxilAddrW-1:0] reg_rd_addr_o,
    input  logic [AxilDataW-1:0] reg_rd_data_i,
    input  logic                 reg_rd_err_i
);

  // Readiness after reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Write channel buffers
  logic                 aw_full_q;
  logic [AxilAddrW-1:0] aw_addr_q;
  logic                 w_full_q;
  logic [AxilDataW-1:0] w_data_q;
  logic [          3:0] w_strb_q;
  logic                 bvalid_q;
  logic [          1:0] bresp_q;
  logic                 aw_take;
  logic                 w_take;
  logic                 wr_fire;

  assign s_axil_awready_o = alive_q && !aw_full_q;
  assign s_axil_wready_o = alive_q && !w_full_q;
  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign wr_fire = aw_full_q && w_full_q && !bvalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      aw_addr_q <= '0;
      w_full_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      bvalid_q  <= 1'b0;
      bresp_q   <= AxiRespOkay;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i;
      end else if (wr_fire) begin
        aw_full_q <= 1'b0;
      end

      if (w_take) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end else if (wr_fire) begin
        w_full_q <= 1'b0;
      end

      if (wr_fire) begin
        bvalid_q <= 1'b1;
        bresp_q  <= reg_wr_err_i ? AxiRespSlvErr : AxiRespOkay;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;
  assign reg_wr_o = wr_fire;
  assign reg_wr_addr_o = aw_addr_q;
  assign reg_wr_data_o = w_data_q;
  assign reg_wr_strb_o = w_strb_q;

  // Read channel: the address is registered before the register view is
  // decoded, because the view mux does not fit behind an input delay
  logic                 ar_pend_q;
  logic [AxilAddrW-1:0] ar_addr_q;
  logic                 rvalid_q;
  logic [AxilDataW-1:0] rdata_q;
  logic [          1:0] rresp_q;
  logic                 ar_take;

  assign s_axil_arready_o = alive_q && !rvalid_q && !ar_pend_q;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;
  assign reg_rd_addr_o = ar_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_pend_q <= 1'b0;
      ar_addr_q <= '0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= AxiRespOkay;
    end else begin
      if (ar_take) begin
        ar_pend_q <= 1'b1;
        ar_addr_q <= s_axil_araddr_i;
      end else if (ar_pend_q) begin
        ar_pend_q <= 1'b0;
      end

      if (ar_pend_q) begin
        rvalid_q <= 1'b1;
        rdata_q  <= reg_rd_err_i ? '0 : reg_rd_data_i;
        rresp_q  <= reg_rd_err_i ? AxiRespSlvErr : AxiRespOkay;
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o  = rdata_q;
  assign s_axil_rresp_o  = rresp_q;

  // Protocol checks
  `ALR_ASSERT(axil_aw_no_overwrite, aw_take |-> !aw_full_q)
  `ALR_ASSERT(axil_w_no_overwrite, w_take |-> !w_full_q)
  `ALR_ASSERT_HANDSHAKE(axil_b, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `ALR_ASSERT_HANDSHAKE(axil_r, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o})
  `ALR_ASSERT_KNOWN(axil_valid_known, {s_axil_bvalid_o, s_axil_rvalid_o})
  `ALR_COVER(axil_w_before_aw, w_take && !aw_full_q && !aw_take)
  `ALR_COVER(axil_aw_w_together, aw_take && w_take)

endmodule
