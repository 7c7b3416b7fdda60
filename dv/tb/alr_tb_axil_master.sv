// Register driver on the AXI4-Lite slave port
`include "alr_assert.svh"

module alr_tb_axil_master
  import alr_pkg::*;
  import alr_tb_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    output logic [AxilAddrW-1:0] awaddr_o,
    output logic [          2:0] awprot_o,
    output logic                 awvalid_o,
    input  logic                 awready_i,
    output logic [AxilDataW-1:0] wdata_o,
    output logic [          3:0] wstrb_o,
    output logic                 wvalid_o,
    input  logic                 wready_i,
    input  logic [          1:0] bresp_i,
    input  logic                 bvalid_i,
    output logic                 bready_o,
    output logic [AxilAddrW-1:0] araddr_o,
    output logic [          2:0] arprot_o,
    output logic                 arvalid_o,
    input  logic                 arready_i,
    input  logic [AxilDataW-1:0] rdata_i,
    input  logic [          1:0] rresp_i,
    input  logic                 rvalid_i,
    output logic                 rready_o,
    input  logic                 irq_i
);

  bit busy = 0;
  int unsigned timeout_cycles = 10000;

  initial begin
    awaddr_o  = '0;
    awprot_o  = '0;
    awvalid_o = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    wvalid_o  = 1'b0;
    bready_o  = 1'b0;
    araddr_o  = '0;
    arprot_o  = '0;
    arvalid_o = 1'b0;
    rready_o  = 1'b0;
  end

  // Both the main sequence and the ring reader use the port
  task automatic lock();
    while (busy) @(posedge clk_i);
    busy = 1;
  endtask

  task automatic unlock();
    busy = 0;
  endtask

  task automatic write(input logic [AxilAddrW-1:0] addr, input logic [31:0] data);
    bit aw_done = 0;
    bit w_done = 0;
    bit b_done = 0;
    logic [1:0] resp = AxiRespOkay;
    int unsigned waited = 0;
    lock();
    @(posedge clk_i);
    awaddr_o  <= addr;
    awvalid_o <= 1'b1;
    wdata_o   <= data;
    wstrb_o   <= 4'hF;
    wvalid_o  <= 1'b1;
    bready_o  <= 1'b1;
    do begin
      @(posedge clk_i);
      if (awvalid_o && awready_i) begin
        aw_done = 1;
        awvalid_o <= 1'b0;
      end
      if (wvalid_o && wready_i) begin
        w_done = 1;
        wvalid_o <= 1'b0;
      end
      if (bready_o && bvalid_i) begin
        b_done = 1;
        resp   = bresp_i;
        bready_o <= 1'b0;
      end
      waited++;
    end while (!b_done && waited < timeout_cycles);
    if (!b_done) begin
      tb_error($sformatf("register write 0x%03h timed out", addr));
      awvalid_o <= 1'b0;
      wvalid_o  <= 1'b0;
      bready_o  <= 1'b0;
    end else if (!(aw_done && w_done)) begin
      tb_error($sformatf("register write 0x%03h answered before its address and data", addr));
    end else if (resp != AxiRespOkay) begin
      tb_error($sformatf("register write 0x%03h answered %0d", addr, resp));
    end
    unlock();
  endtask

  // With at_once set the address is driven in the current time step, so a call right after a
  // reset release or a write response puts it on the port for the very next clock edge
  task automatic read(input logic [AxilAddrW-1:0] addr, output logic [31:0] data,
                      input bit at_once = 1'b0);
    int unsigned waited = 0;
    if (at_once && busy) tb_error($sformatf("register read 0x%03h could not start at once", addr));
    lock();
    if (!at_once) @(posedge clk_i);
    araddr_o  <= addr;
    arvalid_o <= 1'b1;
    rready_o  <= 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!arready_i && waited < timeout_cycles);
    arvalid_o <= 1'b0;
    while (!rvalid_i && waited < timeout_cycles) begin
      @(posedge clk_i);
      waited++;
    end
    data = rdata_i;
    if (waited >= timeout_cycles) begin
      tb_error($sformatf("register read 0x%03h timed out", addr));
      data = '0;
    end else if (rresp_i != AxiRespOkay) begin
      tb_error($sformatf("register read 0x%03h answered %0d", addr, rresp_i));
    end
    rready_o <= 1'b0;
    unlock();
  endtask

  // Wait for irq_o, or give up after the given number of cycles
  task automatic wait_irq(input longint limit, output bit seen);
    longint waited = 0;
    seen = irq_i;
    while (!seen && waited < limit) begin
      @(posedge clk_i);
      seen = irq_i;
      waited++;
    end
  endtask

  // Checked from the third clock edge on. With random initial values an internal reset net can
  // start low, so its flops see no falling edge and only take their reset at the first clock edge.
  always @(posedge clk_i) begin
    if (!rst_ni && cycle > 2 && (awready_i || wready_i || arready_i || bvalid_i || rvalid_i))
      tb_error("register port active during reset");
  end

  // Slave-side rules
  `ALR_ASSERT_KNOWN(axil_awready_known, awready_i)
  `ALR_ASSERT_KNOWN(axil_wready_known, wready_i)
  `ALR_ASSERT_KNOWN(axil_bvalid_known, bvalid_i)
  `ALR_ASSERT_KNOWN(axil_arready_known, arready_i)
  `ALR_ASSERT_KNOWN(axil_rvalid_known, rvalid_i)
  `ALR_ASSERT_KNOWN(irq_known, irq_i)
  `ALR_ASSERT_HANDSHAKE(axil_b, bvalid_i, bready_o, bresp_i)
  `ALR_ASSERT_HANDSHAKE(axil_r, rvalid_i, rready_o, {rresp_i, rdata_i})

endmodule
