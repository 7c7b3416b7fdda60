// FIFOs and RAM wrappers against queue and array models
`timescale 1ns / 1ps

module tb_common;

  localparam int unsigned FifoWidth = 12;
  localparam int unsigned FifoDepth = 5;
  localparam int unsigned RamWidth = 100;
  localparam int unsigned RamDepth = 600;
  localparam int unsigned RfWidth = 100;
  localparam int unsigned RfDepth = 150;
  localparam int unsigned RamFifoDepth = 48;
  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned seed = 1;

  always #1 clk = ~clk;

  // FIFO under random push and pop
  logic                 clear;
  logic                 push_valid;
  logic                 push_ready;
  logic [FifoWidth-1:0] push_data;
  logic                 pop_valid;
  logic                 pop_ready;
  logic [FifoWidth-1:0] pop_data;
  logic [2:0]           count;
  logic [FifoWidth-1:0] fifo_model[$];

  alr_fifo #(
      .Width(FifoWidth),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // FIFO in a register file, deep enough to use macros
  logic                 rf_clear;
  logic                 rf_push_valid;
  logic                 rf_push_ready;
  logic [RfWidth-1:0]   rf_push_data;
  logic                 rf_pop_valid;
  logic                 rf_pop_ready;
  logic [RfWidth-1:0]   rf_pop_data;
  logic [5:0]           rf_count;
  logic [RfWidth-1:0]   rf_fifo_model[$];

  alr_fifo_ram #(
      .Width(RfWidth),
      .Depth(RamFifoDepth)
  ) u_fifo_ram (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (rf_clear),
      .push_valid_i(rf_push_valid),
      .push_ready_o(rf_push_ready),
      .push_data_i (rf_push_data),
      .pop_valid_o (rf_pop_valid),
      .pop_ready_i (rf_pop_ready),
      .pop_data_o  (rf_pop_data),
      .count_o     (rf_count)
  );

  // Single-port RAM large enough to use macros
  logic                ram_en;
  logic                ram_we;
  logic [9:0]          ram_addr;
  logic [RamWidth-1:0] ram_wdata;
  logic [RamWidth-1:0] ram_rdata;
  logic [RamWidth-1:0] ram_model[RamDepth];
  logic                ram_written[RamDepth];
  logic                read_pending;
  logic [9:0]          read_addr;

  alr_ram_sp #(
      .Width(RamWidth),
      .Depth(RamDepth)
  ) u_ram (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Register file deep and wide enough to tile macros in both directions
  logic               rf_we;
  logic [7:0]         rf_waddr;
  logic [RfWidth-1:0] rf_wdata;
  logic               rf_re;
  logic [7:0]         rf_raddr;
  logic [RfWidth-1:0] rf_rdata;
  logic [RfWidth-1:0] rf_model[RfDepth];
  logic               rf_written[RfDepth];
  logic               rf_read_pending;
  logic [7:0]         rf_read_addr;

  alr_ram_1r1w #(
      .Width(RfWidth),
      .Depth(RfDepth)
  ) u_rf (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .we_i   (rf_we),
      .waddr_i(rf_waddr),
      .wdata_i(rf_wdata),
      .re_i   (rf_re),
      .raddr_i(rf_raddr),
      .rdata_o(rf_rdata)
  );

  function automatic logic [RamWidth-1:0] random_word();
    logic [RamWidth-1:0] word;
    for (int i = 0; i < RamWidth; i += 32) begin
      word[i+:32] = $urandom();
    end
    return word;
  endfunction

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    clear = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    read_pending = 1'b0;
    read_addr = '0;
    for (int i = 0; i < RamDepth; i++) begin
      ram_written[i] = 1'b0;
    end
    rf_clear = 1'b0;
    rf_push_valid = 1'b0;
    rf_push_data = '0;
    rf_pop_ready = 1'b0;
    rf_we = 1'b0;
    rf_waddr = '0;
    rf_wdata = '0;
    rf_re = 1'b0;
    rf_raddr = '0;
    rf_read_pending = 1'b0;
    rf_read_addr = '0;
    for (int i = 0; i < RfDepth; i++) begin
      rf_written[i] = 1'b0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // Check the previous cycle's RAM read
      if (read_pending && ram_written[read_addr] && ram_rdata !== ram_model[read_addr]) begin
        $error("ram read at %0d: got %h, expected %h", read_addr, ram_rdata, ram_model[read_addr]);
        errors++;
      end

      if (rf_read_pending && rf_written[rf_read_addr] && rf_rdata !== rf_model[rf_read_addr]) begin
        $error("register file read at %0d: got %h, expected %h", rf_read_addr, rf_rdata,
               rf_model[rf_read_addr]);
        errors++;
      end

      // FIFO output against the model
      if (pop_valid !== (fifo_model.size() != 0)) begin
        $error("fifo valid %b with %0d entries", pop_valid, fifo_model.size());
        errors++;
      end else if (pop_valid && pop_data !== fifo_model[0]) begin
        $error("fifo data %h, expected %h", pop_data, fifo_model[0]);
        errors++;
      end
      if (count != fifo_model.size()) begin
        $error("fifo count %0d, expected %0d", count, fifo_model.size());
        errors++;
      end

      if (rf_pop_valid !== (rf_fifo_model.size() != 0)) begin
        $error("register file fifo valid %b with %0d entries", rf_pop_valid,
               rf_fifo_model.size());
        errors++;
      end else if (rf_pop_valid && rf_pop_data !== rf_fifo_model[0]) begin
        $error("register file fifo data %h, expected %h", rf_pop_data, rf_fifo_model[0]);
        errors++;
      end
      if (rf_count != rf_fifo_model.size()) begin
        $error("register file fifo count %0d, expected %0d", rf_count, rf_fifo_model.size());
        errors++;
      end

      // New stimulus
      clear = ($urandom_range(0, 499) == 0);
      push_valid = ($urandom_range(0, 99) < 60);
      push_data = FifoWidth'($urandom());
      pop_ready = ($urandom_range(0, 99) < 50);
      ram_en = ($urandom_range(0, 99) < 80);
      ram_we = ($urandom_range(0, 99) < 40);
      ram_addr = 10'($urandom_range(0, RamDepth - 1));
      ram_wdata = random_word();
      // The register-file FIFO alternates between filling and draining
      rf_clear = ($urandom_range(0, 1999) == 0);
      rf_push_valid = ($urandom_range(0, 99) < 60);
      rf_push_data = RfWidth'(random_word());
      rf_pop_ready = ($urandom_range(0, 99) < (((cycle / 500) % 2 == 0) ? 40 : 85));
      rf_we = ($urandom_range(0, 99) < 50);
      rf_waddr = 8'($urandom_range(0, RfDepth - 1));
      rf_wdata = RfWidth'(random_word());
      rf_re = ($urandom_range(0, 99) < 60);
      rf_raddr = 8'($urandom_range(0, RfDepth - 1));
      if (rf_we && rf_re && rf_raddr == rf_waddr) begin
        rf_raddr = 8'((int'(rf_raddr) + 1) % RfDepth);
      end

      // Model update at the coming edge
      @(posedge clk);
      read_pending = ram_en && !ram_we;
      read_addr = ram_addr;
      if (ram_en && ram_we) begin
        ram_model[ram_addr] = ram_wdata;
        ram_written[ram_addr] = 1'b1;
      end
      rf_read_pending = rf_re;
      rf_read_addr = rf_raddr;
      if (rf_we) begin
        rf_model[rf_waddr] = rf_wdata;
        rf_written[rf_waddr] = 1'b1;
      end
      if (rf_clear) begin
        rf_fifo_model.delete();
      end else begin
        if (rf_pop_valid && rf_pop_ready) begin
          void'(rf_fifo_model.pop_front());
        end
        if (rf_push_valid && rf_push_ready) begin
          rf_fifo_model.push_back(rf_push_data);
        end
      end
      if (clear) begin
        fifo_model.delete();
      end else begin
        if (pop_valid && pop_ready) begin
          void'(fifo_model.pop_front());
        end
        if (push_valid && push_ready) begin
          fifo_model.push_back(push_data);
        end
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
