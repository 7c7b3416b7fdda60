// Unit testbench of alr_cabac: coder against the C model, NAL packer on
// zero-heavy payloads, and whole-unit streams with random syntax
`timescale 1ns / 1ps
`include "alr_assert.svh"

module tb_cabac;
  import alr_pkg::*;
  import alr_cabac_pkg::*;

  import "DPI-C" function void model_frame(input int c[14]);
  import "DPI-C" function void model_reset();
  import "DPI-C" function int model_ctu(
    input int info[3],
    input int sao[23],
    inout int cus[768],
    input int coef[1536]
  );
  import "DPI-C" function void model_intra_modes(
    input int x0,
    input int y0,
    inout int cu[48]
  );
  import "DPI-C" function void model_resid_stats(output int stats[6]);
  import "DPI-C" function int model_stream_len();
  import "DPI-C" function int model_stream_byte(input int i);
  import "DPI-C" function int model_nal_count();
  import "DPI-C" function int model_nal_end(input int i);
  import "DPI-C" function void model_arith_start(
    input int p,
    input int qp
  );
  import "DPI-C" function void model_arith_regular(
    input int index,
    input int bin
  );
  import "DPI-C" function void model_arith_bypass(
    input int value,
    input int count
  );
  import "DPI-C" function void model_arith_terminate(input int bin);
  import "DPI-C" function int model_arith_pick(input int carry);
  import "DPI-C" function int model_arith_outstanding();
  import "DPI-C" function int model_arith_finish();

  localparam int unsigned RingSize = 512;
  localparam int GuardCuCyclesP = 93;
  localparam int GuardCuCyclesI = 38;
  localparam int GuardMargin = 16;
  localparam int GuardBudget = 2850;
  localparam logic [AxiAddrW-1:0] RingBase = 40'h10_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = !clk;

  int errors = 0;
  int seed = 1;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
    if (errors > 60) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  // ------------------------------------------------------------------
  // Coder alone: random bins, long outstanding runs and carries
  // ------------------------------------------------------------------
  logic               ar_clear = 1'b0;
  logic               ar_cmd_valid = 1'b0;
  logic               ar_cmd_ready;
  bin_cmd_t           ar_cmd = '0;
  logic               ar_evt_valid;
  logic               ar_evt_ready;
  coder_evt_t         ar_evt;
  logic               ar_ctu_done;
  logic        [23:0] ar_ctu_bits;
  logic               ar_idle;
  logic               ar_p_slice = 1'b1;
  logic signed [ 6:0] ar_qp = 7'sd30;

  alr_cabac_arith u_arith (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (ar_clear),
      .init_p_slice_i(ar_p_slice),
      .slice_qp_i    (ar_qp),
      .cmd_valid_i   (ar_cmd_valid),
      .cmd_ready_o   (ar_cmd_ready),
      .cmd_i         (ar_cmd),
      .evt_valid_o   (ar_evt_valid),
      .evt_ready_i   (ar_evt_ready),
      .evt_o         (ar_evt),
      .ctu_done_o    (ar_ctu_done),
      .ctu_bits_o    (ar_ctu_bits),
      .idle_o        (ar_idle)
  );

  byte unsigned ar_bytes        [$];
  int           ar_max_run = 0;
  logic         ar_stall = 1'b0;

  assign ar_evt_ready = !ar_stall;

  always_ff @(posedge clk) begin
    ar_stall <= ($urandom % 4) == 0;
    if (ar_evt_valid && ar_evt_ready) begin
      if (ar_evt.has_byte) ar_bytes.push_back(ar_evt.byte_value);
      for (int i = 0; i < int'(ar_evt.run_len); i++) ar_bytes.push_back(ar_evt.run_value);
      if (ar_evt.has_tail) ar_bytes.push_back(ar_evt.tail_value);
      if (int'(ar_evt.run_len) > ar_max_run) ar_max_run = int'(ar_evt.run_len);
    end
  end

  // Valid stays up between commands, so a new command follows at once
  task automatic ar_send(input bin_cmd_t c);
    ar_cmd <= c;
    ar_cmd_valid <= 1'b1;
    @(posedge clk);
    while (!ar_cmd_ready) @(posedge clk);
  endtask

  task automatic arith_segment(input int length, input int run_mode);
    bin_cmd_t c;
    int expected_len;
    int kind;
    ar_bytes.delete();
    model_arith_start(int'(ar_p_slice), int'(ar_qp));
    c = '0;
    c.kind = CmdStart;
    c.init_ctx = 1'b1;
    ar_send(c);
    for (int i = 0; i < length; i++) begin
      c = '0;
      kind = $urandom % 10;
      if (run_mode != 0 && i > length / 4 && i < length - 50) begin
        // Bypass bins chosen to keep bits outstanding, with a carry now and then
        c.kind = CmdBypass;
        c.count = 3'd1;
        c.bypass_value = 4'(model_arith_pick(($urandom % 200) == 0));
        model_arith_bypass(int'(c.bypass_value), 1);
      end else if (kind < 6) begin
        // Half of the regular bins carry bypass bins, some of them LPS-heavy
        c.kind = CmdRegular;
        c.ctx  = CtxW'(CtxSig + ($urandom % 6));
        c.bin  = ($urandom % ((i % 3 == 0) ? 2 : 8)) != 0;
        model_arith_regular(int'(c.ctx) - CtxSig, int'(c.bin));
        if (($urandom % 2) == 0) begin
          c.count = 3'(1 + $urandom % 4);
          c.bypass_value = 4'($urandom % (1 << c.count));
          model_arith_bypass(int'(c.bypass_value), int'(c.count));
        end
      end else if (kind < 9) begin
        c.kind = CmdBypass;
        c.count = 3'(1 + $urandom % 4);
        c.bypass_value = 4'($urandom % (1 << c.count));
        model_arith_bypass(int'(c.bypass_value), int'(c.count));
      end else begin
        c.kind = CmdTerm;
        c.bin  = 1'b0;
        model_arith_terminate(0);
      end
      ar_send(c);
    end
    c = '0;
    c.kind = CmdTerm;
    c.bin = 1'b1;
    c.ctu_end = 1'b1;
    c.row_end = 1'b1;
    model_arith_terminate(1);
    ar_send(c);
    ar_cmd_valid <= 1'b0;
    expected_len = model_arith_finish();
    repeat (20) @(posedge clk);
    while (!ar_idle) @(posedge clk);
    repeat (4) @(posedge clk);
    if (ar_bytes.size() != expected_len) begin
      fail($sformatf("coder segment: %0d bytes, model %0d", ar_bytes.size(), expected_len));
    end else begin
      for (int i = 0; i < expected_len; i++) begin
        if (ar_bytes[i] != byte'(model_stream_byte(i))) begin
          fail($sformatf(
               "coder segment: byte %0d is %02x, model %02x", i, ar_bytes[i], model_stream_byte(i)
               ));
          break;
        end
      end
    end
  endtask

  // ------------------------------------------------------------------
  // NAL packer alone: payloads full of zero bytes
  // ------------------------------------------------------------------
  logic       np_hdr_valid = 1'b0;
  logic       np_hdr_ready;
  nal_byte_t  np_hdr = '0;
  logic       np_evt_valid = 1'b0;
  logic       np_evt_ready;
  coder_evt_t np_evt = '0;
  logic       np_word_valid;
  logic       np_word_ready;
  out_word_t  np_word;
  logic       np_idle;

  alr_cabac_nal u_nal (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (1'b0),
      .hdr_valid_i (np_hdr_valid),
      .hdr_ready_o (np_hdr_ready),
      .hdr_i       (np_hdr),
      .evt_valid_i (np_evt_valid),
      .evt_ready_o (np_evt_ready),
      .evt_i       (np_evt),
      .word_valid_o(np_word_valid),
      .word_ready_i(np_word_ready),
      .word_o      (np_word),
      .idle_o      (np_idle)
  );

  byte unsigned np_out[$];
  int np_nal_ends[$];
  logic np_stall = 1'b0;

  assign np_word_ready = !np_stall;

  always_ff @(posedge clk) begin
    np_stall <= ($urandom % 3) == 0;
    if (np_word_valid && np_word_ready) begin
      for (int i = 0; i < int'(np_word.count); i++) np_out.push_back(np_word.data[8*i+:8]);
      if (np_word.nal_last) np_nal_ends.push_back(np_out.size());
      if (!np_word.nal_last && np_word.count != 4'd8) fail("NAL word short before the NAL end");
    end
  end

  task automatic nal_unit(input int header_len, input int data_events,
                          ref byte unsigned payload[$]);
    nal_byte_t b;
    coder_evt_t e;
    byte unsigned v;
    // Start code and NAL header pass without emulation prevention
    for (int i = 0; i < 6; i++) begin
      b = '0;
      b.value = (i == 3) ? 8'h01 : (i == 4) ? 8'h02 : (i == 5) ? 8'h01 : 8'h00;
      b.no_ep = 1'b1;
      np_hdr <= b;
      np_hdr_valid <= 1'b1;
      @(posedge clk);
      while (!np_hdr_ready) @(posedge clk);
    end
    for (int i = 0; i < header_len; i++) begin
      b = '0;
      v = (($urandom % 4) != 0) ? 8'h00 : 8'($urandom % 5);
      b.value = v;
      b.to_cabac = (i == header_len - 1);
      payload.push_back(v);
      np_hdr <= b;
      np_hdr_valid <= 1'b1;
      @(posedge clk);
      while (!np_hdr_ready) @(posedge clk);
    end
    np_hdr_valid <= 1'b0;
    for (int i = 0; i < data_events; i++) begin
      e = '0;
      e.has_byte = ($urandom % 3) != 0;
      e.byte_value = 8'($urandom % 4);
      e.run_len = RunW'(($urandom % 3 == 0) ? $urandom % 40 : 0);
      e.run_value = (($urandom % 2) == 0) ? 8'h00 : 8'hFF;
      e.last = (i == data_events - 1);
      if (e.last) begin
        e.has_byte = 1'b1;
        e.byte_value = 8'h80;
        e.run_len = '0;
      end
      if (!e.has_byte && e.run_len == '0) e.run_len = RunW'(1);
      e.has_tail   = !e.last && (($urandom % 4) == 0);
      e.tail_value = 8'($urandom % 4);
      if (e.has_byte) payload.push_back(e.byte_value);
      for (int k = 0; k < int'(e.run_len); k++) payload.push_back(e.run_value);
      if (e.has_tail) payload.push_back(e.tail_value);
      np_evt <= e;
      np_evt_valid <= 1'b1;
      @(posedge clk);
      while (!np_evt_ready) @(posedge clk);
    end
    np_evt_valid <= 1'b0;
  endtask

  task automatic nal_test(input int unit_count);
    byte unsigned payloads[$];
    byte unsigned unescaped[$];
    int pos;
    int zeros;
    int start;
    np_out.delete();
    np_nal_ends.delete();
    for (int u = 0; u < unit_count; u++) begin
      nal_unit(1 + $urandom % 20, 1 + $urandom % 60, payloads);
    end
    repeat (50) @(posedge clk);
    while (!np_idle) @(posedge clk);
    repeat (10) @(posedge clk);
    // Every NAL unit: start code, header, then a payload free of start-code prefixes
    pos   = 0;
    start = 0;
    foreach (np_nal_ends[n]) begin
      if (np_out[pos] != 0 || np_out[pos+1] != 0 || np_out[pos+2] != 0 || np_out[pos+3] != 1) begin
        fail($sformatf("NAL %0d does not start with a start code", n));
      end
      zeros = 0;
      for (int i = pos + 6; i < np_nal_ends[n]; i++) begin
        if (zeros >= 2 && np_out[i] <= 8'h03) begin
          if (np_out[i] != 8'h03)
            fail($sformatf("start-code prefix node_inside NAL %0d at %0d", n, i));
          zeros = 0;
          continue;
        end
        unescaped.push_back(np_out[i]);
        zeros = (np_out[i] == 0) ? zeros + 1 : 0;
      end
      pos = np_nal_ends[n];
    end
    if (np_nal_ends.size() != unit_count)
      fail($sformatf("NAL test: %0d NAL ends for %0d NAL units", np_nal_ends.size(), unit_count));
    if (unescaped.size() != payloads.size()) begin
      fail($sformatf("NAL test: %0d payload bytes back, %0d sent", unescaped.size(), payloads.size()
           ));
    end else begin
      foreach (payloads[i]) begin
        if (payloads[i] != unescaped[i]) begin
          fail($sformatf("NAL test: payload byte %0d differs", i));
          break;
        end
      end
    end
    $display("NAL test: %0d NAL units, %0d payload bytes, %0d bytes out", unit_count,
             payloads.size(), np_out.size());
  endtask

  // ------------------------------------------------------------------
  // Whole unit
  // ------------------------------------------------------------------
  logic                         clear = 1'b0;
  frame_cfg_t                   cfg = '0;
  logic                         slot_start = 1'b0;
  token_vec_t                   tokens = '0;
  logic                         done;
  logic                         syn_rd_valid;
  logic         [          1:0] syn_rd_bank;
  logic         [          3:0] syn_rd_idx;
  cu_syn_t                      syn_rd_cu;
  ctu_syn_t     [ SynBanks-1:0] ctu_syn;
  logic                         coef_rd_valid;
  coef_rd_t                     coef_rd;
  coef_sb_t                     coef_rd_data;
  sao_param_t   [ SaoBanks-1:0] sao_param;
  logic         [AxisDataW-1:0] tdata;
  logic         [AxisKeepW-1:0] tkeep;
  logic                         tlast;
  logic                         tuser;
  logic                         tvalid;
  logic                         tready = 1'b1;
  logic                         req_valid;
  logic                         req_ready = 1'b0;
  mem_wr_req_t                  req;
  logic                         beat_valid;
  logic                         beat_ready = 1'b0;
  mem_wr_beat_t                 beat;
  logic                         resp_valid = 1'b0;
  logic                         resp_err = 1'b0;
  logic                         ring_err;
  logic         [         31:0] rdptr = '0;
  logic         [         31:0] wrptr;
  logic                         bits_valid;
  ctu_bits_t                    bits;
  logic                         row_done;
  logic                         out_idle;

  alr_cabac u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .clear_i             (clear),
      .cfg_i               (cfg),
      .slot_start_i        (slot_start),
      .tokens_i            (tokens),
      .done_o              (done),
      .syn_rd_valid_o      (syn_rd_valid),
      .syn_rd_bank_o       (syn_rd_bank),
      .syn_rd_idx_o        (syn_rd_idx),
      .syn_rd_cu_i         (syn_rd_cu),
      .ctu_syn_i           (ctu_syn),
      .coef_rd_valid_o     (coef_rd_valid),
      .coef_rd_o           (coef_rd),
      .coef_rd_data_i      (coef_rd_data),
      .sao_param_i         (sao_param),
      .m_axis_tdata_o      (tdata),
      .m_axis_tkeep_o      (tkeep),
      .m_axis_tlast_o      (tlast),
      .m_axis_tuser_o      (tuser),
      .m_axis_tvalid_o     (tvalid),
      .m_axis_tready_i     (tready),
      .ring_wr_req_valid_o (req_valid),
      .ring_wr_req_ready_i (req_ready),
      .ring_wr_req_o       (req),
      .ring_wr_beat_valid_o(beat_valid),
      .ring_wr_beat_ready_i(beat_ready),
      .ring_wr_beat_o      (beat),
      .ring_wr_resp_valid_i(resp_valid),
      .ring_wr_resp_err_i  (resp_err),
      .ring_rdptr_i        (rdptr),
      .ring_wrptr_o        (wrptr),
      .ring_err_o          (ring_err),
      .ctu_bits_valid_o    (bits_valid),
      .ctu_bits_o          (bits),
      .row_done_o          (row_done),
      .out_idle_o          (out_idle)
  );

  // Behavioural syntax buffer of alr_md: records one cycle, levels two cycles
  cu_syn_t  cu_mem          [SynBanks][MaxCusPerCtu];
  int       coef_mem        [SynBanks][        1536];
  logic     coef_pipe_valid;
  coef_rd_t coef_pipe;

  always_ff @(posedge clk) begin
    if (syn_rd_valid) syn_rd_cu <= cu_mem[syn_rd_bank][syn_rd_idx];
    coef_pipe_valid <= coef_rd_valid;
    coef_pipe <= coef_rd;
    coef_rd_data <= 'x;
    if (coef_pipe_valid) begin
      for (int i = 0; i < 16; i++) begin
        int x;
        int y;
        x = 4 * int'(coef_pipe.sb_x) + i % 4;
        y = 4 * int'(coef_pipe.sb_y) + i / 4;
        if (coef_pipe.comp == CompY) coef_rd_data[i] <= 16'(coef_mem[coef_pipe.bank][y*32+x]);
        else
          coef_rd_data[i] <= 16'(coef_mem[coef_pipe.bank][1024 + (int'(coef_pipe.comp) - 1) *
                                                           256 + y * 16 + x]);
      end
    end
  end

  // Coder commands, to compare a CTU's cycles with its coder work
  int coder_cmds = 0;
  int coder_waits = 0;
  int bin_idle = 0;

  always_ff @(posedge clk) begin
    if (u_dut.coder_cmd_valid && u_dut.coder_cmd_ready) coder_cmds++;
    if (u_dut.coder_cmd_valid && !u_dut.coder_cmd_ready) coder_waits++;
    if (u_dut.bin_busy && !u_dut.bin_cmd_valid) bin_idle++;
  end

  // Stream sink with backpressure
  byte unsigned axis_bytes[$];
  int axis_nal_ends[$];
  int axis_au_starts[$];
  int tready_percent = 80;
  int rows_done = 0;
  int close_beats = 0;

  always_ff @(posedge clk) begin
    tready <= ($urandom % 100) < tready_percent;
    if (row_done) rows_done++;
    if (tvalid && tready) begin
      if (tuser) axis_au_starts.push_back(axis_bytes.size());
      for (int i = 0; i < 8; i++) begin
        if (tkeep[i]) axis_bytes.push_back(tdata[8*i+:8]);
      end
      if (tlast) axis_nal_ends.push_back(axis_bytes.size());
      if (tlast && tkeep == 8'h01 && tdata[7:0] == 8'h00) close_beats++;
    end
  end

  // Ring memory, write client and a software reader that keeps every byte
  byte unsigned ring_mem[RingSize];
  byte unsigned ring_seen[$];
  mem_wr_req_t req_queue[$];
  mem_wr_beat_t beat_queue[$];
  int resp_delay[$];
  int ring_read = 0;
  logic ring_sw_reset = 1'b0;
  int ring_reader_percent = 30;
  int ring_size_now = RingSize;

  // Error injection on one ring write response, and the bytes the write
  // pointer has passed over since the last reset
  int resp_count = 0;
  int fail_resp = -1;
  int ring_errors = 0;
  int ring_written = 0;
  int written_at_error = -1;
  logic [31:0] wrptr_seen = '0;

  always_ff @(posedge clk) begin
    req_ready  <= ($urandom % 4) != 0;
    beat_ready <= ($urandom % 4) != 0;
    resp_valid <= 1'b0;
    if (req_valid && req_ready) begin
      req_queue.push_back(req);
      if (req.addr < RingBase || req.addr >= RingBase + ring_size_now || req.len != 0) begin
        fail("ring request outside the ring or longer than a beat");
      end
    end
    if (beat_valid && beat_ready) beat_queue.push_back(beat);
    if (req_queue.size() != 0 && beat_queue.size() != 0) begin
      mem_wr_req_t  r;
      mem_wr_beat_t w;
      r = req_queue.pop_front();
      w = beat_queue.pop_front();
      for (int i = 0; i < 16; i++) begin
        if (w.strb[i]) ring_mem[(int'(r.addr-RingBase)+i)%ring_size_now] = w.data[8*i+:8];
      end
      resp_delay.push_back(3 + $urandom % 20);
    end
    foreach (resp_delay[i]) resp_delay[i]--;
    resp_err <= 1'b0;
    if (resp_delay.size() != 0 && resp_delay[0] <= 0) begin
      resp_valid <= 1'b1;
      resp_err   <= (resp_count == fail_resp);
      resp_count++;
      void'(resp_delay.pop_front());
    end
    if (ring_err) begin
      ring_errors++;
      written_at_error = ring_written;
      if (!resp_valid || !resp_err) fail("ring error reported without an error response");
    end
    if (ring_sw_reset) begin
      wrptr_seen   <= '0;
      ring_written <= 0;
    end else if (wrptr != wrptr_seen) begin
      wrptr_seen   <= wrptr;
      ring_written <= ring_written + int'((wrptr - wrptr_seen + ring_size_now) % ring_size_now);
    end
    if (ring_sw_reset) begin
      rdptr <= '0;
    end else if (($urandom % 100) < ring_reader_percent && rdptr != wrptr && cfg.ring_en) begin
      ring_seen.push_back(ring_mem[rdptr]);
      ring_read++;
      rdptr <= (rdptr + 1) % ring_size_now;
    end
  end

  // Random syntax for one CTU
  int info_a[3];
  int sao_a[23];
  int cus_a[768];
  int coef_a[1536];

  function automatic int rnd(input int n);
    return int'($urandom % n);
  endfunction

  function automatic int level();
    int r;
    int v;
    r = rnd(100);
    if (r < 45) v = 0;
    else if (r < 75) v = 1;
    else if (r < 88) v = 2 + rnd(2);
    else if (r < 97) v = 4 + rnd(30);
    else if (r < 99) v = 34 + rnd(3000);
    else v = 3000 + rnd(29768);
    return rnd(2) ? -v : v;
  endfunction

  // One block in eight is dense, so that sub-blocks with many signs and
  // remaining levels occur
  task automatic fill_block(input int comp, input int x0, input int y0, input int size);
    int any;
    int dense;
    any   = 0;
    dense = (rnd(8) == 0);
    for (int y = 0; y < size; y++) begin
      for (int x = 0; x < size; x++) begin
        int v;
        v = (dense ? (rnd(4) != 0) : (rnd(4) == 0)) ? level() : 0;
        if (comp == 0) coef_a[(y0+y)*32+x0+x] = v;
        else coef_a[1024+(comp-1)*256+(y0+y)*16+x0+x] = v;
        any |= (v != 0);
      end
    end
    if (!any) begin
      int v;
      v = level();
      if (v == 0) v = 1;
      if (comp == 0) coef_a[(y0+rnd(size))*32+x0+rnd(size)] = v;
      else coef_a[1024+(comp-1)*256+(y0+rnd(size))*16+x0+rnd(size)] = v;
    end
  endtask

  function automatic int coef_get(input int comp, input int x, input int y);
    return (comp == 0) ? coef_a[y*32+x] : coef_a[1024+(comp-1)*256+y*16+x];
  endfunction

  function automatic void coef_put(input int comp, input int x, input int y, input int v);
    if (comp == 0) coef_a[y*32+x] = v;
    else coef_a[1024+(comp-1)*256+y*16+x] = v;
  endfunction

  // Scans: 0 up-right diagonal, 1 horizontal, 2 vertical
  int diag_x[4][64];
  int diag_y[4][64];

  function automatic void init_scans();
    for (int l = 0; l < 4; l++) begin
      int k;
      k = 0;
      for (int d = 0; d < (2 << l) - 1; d++) begin
        for (int y = (1 << l) - 1; y >= 0; y--) begin
          if (d - y >= 0 && d - y < (1 << l)) begin
            diag_x[l][k] = d - y;
            diag_y[l][k] = y;
            k++;
          end
        end
      end
    end
  endfunction

  function automatic void scan_xy(input int log2_side, input int scan, input int i, output int x,
                                  output int y);
    if (scan == 1) begin
      x = i % (1 << log2_side);
      y = i / (1 << log2_side);
    end else if (scan == 2) begin
      x = i / (1 << log2_side);
      y = i % (1 << log2_side);
    end else begin
      x = diag_x[log2_side][i];
      y = diag_y[log2_side][i];
    end
  endfunction

  function automatic int mode_scan(input int mode);
    if (mode >= 6 && mode <= 14) return 2;
    if (mode >= 22 && mode <= 30) return 1;
    return 0;
  endfunction

  function automatic int luma_scan(input cu_syn_t c, input int t, input int log2);
    if (c.pred != PredIntra || log2 > 3) return 0;
    return mode_scan(int'(c.luma_mode[(c.part == PartNxN) ? t : 0]));
  endfunction

  function automatic int chroma_scan(input cu_syn_t c, input int log2);
    if (c.pred != PredIntra || log2 != 2) return 0;
    return mode_scan(int'(c.chroma_mode));
  endfunction

  // One block in its scan: the level and the position in the block of each scan index
  int scan_level[1024];
  int scan_x[1024];
  int scan_y[1024];

  function automatic void load_scan(input int comp, input int x0, input int y0, input int log2,
                                    input int scan);
    for (int i = 0; i < (1 << (2 * (log2 - 2))); i++) begin
      int xs;
      int ys;
      scan_xy(log2 - 2, scan, i, xs, ys);
      for (int n = 0; n < 16; n++) begin
        int xp;
        int yp;
        scan_xy(2, scan, n, xp, yp);
        scan_x[16*i+n] = 4 * xs + xp;
        scan_y[16*i+n] = 4 * ys + yp;
        scan_level[16*i+n] = coef_get(comp, x0 + 4 * xs + xp, y0 + 4 * ys + yp);
      end
    end
  endfunction

  function automatic int last_prefix(input int v);
    int b;
    if (v < 4) return v;
    b = 1;
    while ((v >> (b + 1)) != 0) b++;
    return 2 * b + ((v >> (b - 1)) & 1);
  endfunction

  // Bin guard charge, as the Mode decision document gives it, of the block in scan_level with
  // every level from scan index count on taken as zero. A block without a level gives 0.
  function automatic int guard_charge(input int log2, input int scan, input int count);
    int nsb;
    int last;
    int lsb;
    int last_x;
    int last_y;
    int prefix_x;
    int prefix_y;
    int suffix;
    int coded;
    int sb0_empty;
    int sig;
    int regular;
    int bypass;
    int idle;
    nsb  = 1 << (2 * (log2 - 2));
    last = -1;
    for (int j = 0; j < count; j++) if (scan_level[j] != 0) last = j;
    if (last < 0) return 0;
    lsb = last / 16;

    // Last position, swapped for the vertical scan
    last_x = (scan == 2) ? scan_y[last] : scan_x[last];
    last_y = (scan == 2) ? scan_x[last] : scan_y[last];
    prefix_x = last_prefix(last_x);
    prefix_y = last_prefix(last_y);
    suffix = (prefix_x > 3) ? (prefix_x >> 1) - 1 : 0;
    suffix += (prefix_y > 3) ? (prefix_y >> 1) - 1 : 0;
    regular = prefix_x + int'(prefix_x < 2 * log2 - 1) + prefix_y + int'(prefix_y < 2 * log2 - 1);
    regular += (lsb > 1) ? lsb - 1 : 0;
    bypass = (suffix > 4) ? (suffix + 3) / 4 - 1 : 0;

    // Coded sub-blocks
    sig = last % 16;
    coded = 0;
    sb0_empty = 1;
    for (int i = 0; i <= lsb; i++) begin
      int n;
      int top;
      int e;
      int f;
      int dc_only;
      n = 0;
      top = 0;
      e = 0;
      f = 0;
      for (int k = 16 * i; k < 16 * i + 16 && k <= last; k++) begin
        int v;
        v = (scan_level[k] < 0) ? -scan_level[k] : scan_level[k];
        if (v == 0) continue;
        n++;
        if (v > top) top = v;
        if (v >= 2) begin
          e += 1 + int'(v >= 5) + int'(v >= 11) + int'(v >= 35) + int'(v >= 131) + int'(v >= 515)
               + int'(v >= 2051) + int'(v >= 8195);
        end
        if (v >= 2 && v <= 4) f++;
      end
      if (n == 0) continue;
      if (i == 0) sb0_empty = 0;
      dc_only = (n == 1 && scan_level[16*i] != 0);
      coded++;
      if (i < lsb) sig += 16 - dc_only;
      if (i == 0 && lsb > 0) sig += dc_only;
      regular += ((n < 8) ? n : 8) + int'(top > 1);
      bypass += ((n > 4) ? (n + 3) / 4 - 1 : 0) + e + ((n > 8) ? n - 8 : 0);
      if (top > 24) bypass += f + ((n > 8) ? n - 8 : 0);
    end
    if (lsb > 0 && sb0_empty) sig += 16;
    regular += sig;
    idle = ((nsb == 1) ? 6 : 9 + nsb) + 2 * (coded + sb0_empty);
    return regular + bypass + idle;
  endfunction

  function automatic int guard_block(input int comp, input int x0, input int y0, input int log2,
                                     input int scan);
    load_scan(comp, x0, y0, log2, scan);
    return guard_charge(log2, scan, 16 << (2 * (log2 - 2)));
  endfunction

  // Worst case for S4: every block of every intra CU filled with dense levels, cut in its scan
  // to the room the bin guard has left, then kept or dropped by the guard's rule exactly as
  // alr_md applies it
  int guard_mode = 0;
  int guard_log2 = 3;
  int guard_level_max = 300;
  int guard_reserve_now = 0;
  int guard_cut = 0;
  int guard_stats[6];
  string stat_names[6] = '{
      "block in the diagonal scan",
      "block in the horizontal scan",
      "block in the vertical scan",
      "remaining level with Rice parameter 4",
      "sub-block with more than eight levels",
      "block with sub-block 0 empty"
  };
  int guard_patterns[7];
  int guard_ctu_pattern = 0;
  int guard_ctu_count = 0;
  int pattern_ctus[8];
  int pattern_worst[8];

  // Magnitudes at and around the steps of a remaining level's charge
  int guard_steps[25] = '{
      1, 2, 3, 4, 5, 6, 10, 11, 12, 24, 25, 26, 34, 35, 36, 130, 131, 514, 515, 2050, 2051, 8194,
      8195, 16384, 32767
  };

  // Patterns: 0 noise, 1 ones and twos, 2 noise in some sub-blocks but never in sub-block 0,
  // 3 one level at position 0 of some sub-blocks, 4 the step magnitudes, 5 noise up to the
  // largest level, 6 about one to three small levels anywhere. A CTU takes one of them for
  // all its blocks, or (7) one per block.
  task automatic guard_fill(input int comp, input int x0, input int y0, input int log2);
    int pattern;
    int any;
    int sparse;
    bit sub_on[64];
    pattern = (guard_ctu_pattern < 7) ? guard_ctu_pattern : rnd(7);
    sparse = 1 + rnd(3);
    if (pattern == 2 && log2 == 2) pattern = 0;
    guard_patterns[pattern]++;
    foreach (sub_on[i]) sub_on[i] = (rnd(2) != 0);
    if (pattern == 2) begin
      sub_on[0] = 1'b0;
      sub_on[1] = 1'b1;
    end
    any = 0;
    for (int y = 0; y < (1 << log2); y++) begin
      for (int x = 0; x < (1 << log2); x++) begin
        int v;
        bit on;
        on = sub_on[(y/4)*8+x/4];
        case (pattern)
          0: v = (rnd(10) != 0) ? 1 + rnd(guard_level_max) : 0;
          1: v = (rnd(5) != 0) ? 1 + rnd(2) : 0;
          2: v = (on && rnd(4) != 0) ? 1 + rnd(guard_level_max) : 0;
          3: v = (on && x % 4 == 0 && y % 4 == 0) ? 1 + rnd(guard_level_max) : 0;
          4: v = (rnd(10) < 7) ? guard_steps[rnd(25)] : 0;
          5: v = (rnd(10) != 0) ? 1 + rnd(32767) : 0;
          default: v = (rnd(1 << (2 * log2)) < sparse) ? 1 + rnd(3) : 0;
        endcase
        if (rnd(2)) v = -v;
        coef_put(comp, x0 + x, y0 + y, v);
        any |= (v != 0);
      end
    end
    if (!any && log2 == 2) coef_put(comp, x0 + rnd(4), y0 + rnd(4), 1 + rnd(guard_level_max));
    else if (!any) coef_put(comp, x0 + 4, y0, 1 + rnd(guard_level_max));
  endtask

  // Cuts the block at the longest scan prefix whose charge fits the room
  task automatic guard_trim(input int comp, input int x0, input int y0, input int log2,
                            input int scan, input int room);
    int low;
    int high;
    int total;
    total = 16 << (2 * (log2 - 2));
    low   = 0;
    high  = total;
    while (high - low > 1) begin
      int middle;
      middle = (low + high) / 2;
      if (guard_charge(log2, scan, middle) <= room) low = middle;
      else high = middle;
    end
    if (guard_charge(log2, scan, low) == 0) return;
    for (int j = low; j < total; j++) coef_put(comp, x0 + scan_x[j], y0 + scan_y[j], 0);
    guard_cut++;
  endtask

  function automatic logic signed [15:0] mvd_value();
    int r;
    int v;
    r = rnd(10);
    if (r < 2) v = 0;
    else if (r < 4) v = 1;
    else if (r < 8) v = rnd(64);
    else v = rnd(16384);
    return 16'(rnd(2) ? -v : v);
  endfunction

  int qg_done;

  int guard_used;
  int guard_dropped = 0;

  function automatic int guard_cu_cycles();
    return (cfg.slice_type == SliceI) ? GuardCuCyclesI : GuardCuCyclesP;
  endfunction

  int guard_kept = 0;
  int guard_max_cycles = 0;

  // A block that does not fit is cut to fit in three cases of four, and left to the guard's
  // drop in the fourth
  task automatic guard_keep(input int comp, input int x0, input int y0, input int log2,
                            input int scan, input int cus_after, output bit keep);
    int cost;
    int room;
    guard_fill(comp, x0, y0, log2);
    cost = guard_block(comp, x0, y0, log2, scan);
    room = GuardBudget - guard_used - guard_cu_cycles() * cus_after - guard_reserve_now;
    if (cost > room && rnd(4) != 0) begin
      guard_trim(comp, x0, y0, log2, scan, room);
      cost = guard_block(comp, x0, y0, log2, scan);
    end
    keep = (guard_used + cost + guard_cu_cycles() * cus_after + guard_reserve_now <= GuardBudget);
    if (keep) begin
      guard_used += cost;
      guard_kept++;
      return;
    end
    guard_dropped++;
    for (int y = y0; y < y0 + (1 << log2); y++) begin
      for (int x = x0; x < x0 + (1 << log2); x++) begin
        if (comp == 0) coef_a[y*32+x] = 0;
        else coef_a[1024+(comp-1)*256+y*16+x] = 0;
      end
    end
  endtask

  // Blocks in coding order: luma, Cb, Cr per unit, and the chroma of a split
  // 8x8 CU after its last luma block
  task automatic guard_cu(inout cu_syn_t c, input int n);
    int x;
    int y;
    int log2;
    int after;
    bit keep;
    x = int'(c.x8) * 8;
    y = int'(c.y8) * 8;
    log2 = int'(c.log2_size);
    after = (1 << (2 * (5 - guard_log2))) - 1 - n;
    if (c.part == PartNxN) begin
      for (int b = 0; b < 4; b++) begin
        guard_keep(0, x + (b % 2) * 4, y + (b / 2) * 4, 2, luma_scan(c, b, 2), after, keep);
        c.cbf_luma[b] = keep;
      end
      guard_keep(1, x / 2, y / 2, 2, chroma_scan(c, 2), after, keep);
      c.cbf_cb[0] = keep;
      guard_keep(2, x / 2, y / 2, 2, chroma_scan(c, 2), after, keep);
      c.cbf_cr[0] = keep;
    end else begin
      guard_keep(0, x, y, log2, luma_scan(c, 0, log2), after, keep);
      c.cbf_luma[0] = keep;
      guard_keep(1, x / 2, y / 2, log2 - 1, chroma_scan(c, log2 - 1), after, keep);
      c.cbf_cb[0] = keep;
      guard_keep(2, x / 2, y / 2, log2 - 1, chroma_scan(c, log2 - 1), after, keep);
      c.cbf_cr[0] = keep;
    end
  endtask
  int child_chroma_blocks = 0;
  cu_syn_t cu_gen[MaxCusPerCtu];
  int num_cu;

  task automatic gen_cu(input int n, input int x8, input int y8, input int log2, input int ctu_x,
                        input int ctu_y);
    cu_syn_t c;
    int npu;
    int split_tu;
    int size;
    int has_cbf;
    int qg_log2;
    int qp_range;
    c = '0;
    if (guard_mode) guard_used += guard_cu_cycles();
    size = 1 << log2;
    c.x8 = 2'(x8);
    c.y8 = 2'(y8);
    c.log2_size = 3'(log2);
    if (cfg.slice_type == SliceI) c.pred = PredIntra;
    else c.pred = pred_e'((rnd(10) < 3) ? PredSkip : (rnd(10) < 6) ? PredInter : PredIntra);
    if (guard_mode) c.pred = PredIntra;
    if (c.pred == PredSkip) begin
      c.merge_flag[0] = 1'b1;
      c.merge_idx[0]  = 3'(rnd(5));
    end else if (c.pred == PredIntra) begin
      c.part = (log2 == 3 && rnd(2)) ? PartNxN : Part2Nx2N;
      npu = (c.part == PartNxN) ? 4 : 1;
      for (int j = 0; j < npu; j++) begin
        c.prev_intra_flag[j] = 1'(rnd(2));
        if (c.prev_intra_flag[j]) c.mpm_idx[j] = 2'(rnd(3));
        else c.rem_mode[j] = 5'(rnd(32));
      end
      c.chroma_pred_mode = 3'(rnd(5));

      // The guard needs the scans before the model has coded the CTU
      if (guard_mode) begin
        int modes[48];
        foreach (modes[i]) modes[i] = 0;
        modes[2] = log2;
        modes[3] = int'(c.pred);
        modes[4] = int'(c.part);
        for (int j = 0; j < 4; j++) begin
          modes[15+j] = int'(c.prev_intra_flag[j]);
          modes[19+j] = int'(c.mpm_idx[j]);
          modes[23+j] = int'(c.rem_mode[j]);
        end
        modes[31] = int'(c.chroma_pred_mode);
        model_intra_modes(ctu_x * 32 + x8 * 8, ctu_y * 32 + y8 * 8, modes);
        for (int j = 0; j < 4; j++) c.luma_mode[j] = 6'(modes[27+j]);
        c.chroma_mode = 6'(modes[32]);
      end
    end else begin
      if (log2 == 3) c.part = part_mode_e'(rnd(3));
      else if (cfg.amp_en) c.part = part_mode_e'(rnd(7) < 3 ? rnd(3) : 4 + rnd(4));
      else c.part = part_mode_e'(rnd(3));
      npu = (c.part == Part2Nx2N) ? 1 : 2;
      for (int j = 0; j < npu; j++) begin
        c.merge_flag[j] = 1'(rnd(2));
        if (c.merge_flag[j]) c.merge_idx[j] = 3'(rnd(5));
        else begin
          c.mvd[j].x = mvd_value();
          c.mvd[j].y = mvd_value();
          c.mvp_flag[j] = 1'(rnd(2));
        end
      end
      c.rqt_root_cbf = (c.part == Part2Nx2N && c.merge_flag[0]) ? 1'b1 : 1'(rnd(3) != 0);
    end
    split_tu = (c.pred == PredIntra) ? (c.part == PartNxN) : (c.part != Part2Nx2N);

    // Residual
    has_cbf  = 0;
    if (c.pred == PredIntra || (c.pred == PredInter && c.rqt_root_cbf)) begin
      // A split 16x16 or 32x32 CU has one chroma TU per child, the others one in all
      if (split_tu && log2 > 3) begin
        for (int b = 0; b < 4; b++) begin
          c.cbf_cb[b] = 1'(rnd(3) == 0);
          c.cbf_cr[b] = 1'(rnd(3) == 0);
        end
      end else begin
        c.cbf_cb[0] = 1'(rnd(3) == 0);
        c.cbf_cr[0] = 1'(rnd(3) == 0);
      end
      if (!split_tu) begin
        c.cbf_luma[0] = 1'(rnd(2));
        if (c.pred == PredInter && !c.cbf_cb && !c.cbf_cr) c.cbf_luma[0] = 1'b1;
      end else begin
        for (int b = 0; b < 4; b++) c.cbf_luma[b] = 1'(rnd(2));
      end
      if (guard_mode) begin
        c.cbf_luma = split_tu ? 4'hF : 4'h1;
        c.cbf_cb   = 4'h1;
        c.cbf_cr   = 4'h1;
      end
      if (guard_mode) guard_cu(c, n);
      else begin
        for (int b = 0; b < 4; b++) begin
          if (c.cbf_luma[b]) begin
            if (split_tu)
              fill_block(0, x8 * 8 + (b % 2) * size / 2, y8 * 8 + (b / 2) * size / 2, size / 2);
            else fill_block(0, x8 * 8, y8 * 8, size);
          end
        end
        if (split_tu && log2 > 3) begin
          for (int b = 0; b < 4; b++) begin
            int cx;
            int cy;
            cx = x8 * 4 + (b % 2) * size / 4;
            cy = y8 * 4 + (b / 2) * size / 4;
            if (c.cbf_cb[b]) fill_block(1, cx, cy, size / 4);
            if (c.cbf_cr[b]) fill_block(2, cx, cy, size / 4);
            child_chroma_blocks += int'(c.cbf_cb[b]) + int'(c.cbf_cr[b]);
          end
        end else begin
          if (c.cbf_cb[0]) fill_block(1, x8 * 4, y8 * 4, size / 2);
          if (c.cbf_cr[0]) fill_block(2, x8 * 4, y8 * 4, size / 2);
        end
      end
      has_cbf = (c.cbf_luma != '0) || (c.cbf_cb != '0) || (c.cbf_cr != '0);
    end

    // Quantization group and the CU that carries its delta
    qg_log2 = 5 - int'(cfg.qg_depth);
    if (log2 >= qg_log2 || ((x8 * 8) % (1 << qg_log2) == 0 && (y8 * 8) % (1 << qg_log2) == 0)) begin
      qg_done = 0;
    end
    qp_range = (cfg.fmt == FmtP010) ? 32 : 26;
    if (has_cbf && !qg_done) begin
      c.qp_delta_coded = 1'b1;
      c.qp_delta = 7'((rnd(4) == 0) ? rnd(2 * qp_range) - qp_range : rnd(5) - 2);
      if (guard_mode) c.qp_delta = 7'(rnd(2) ? -qp_range : qp_range - 1);
      qg_done = 1;
    end

    cus_a[n*48+0]  = x8;
    cus_a[n*48+1]  = y8;
    cus_a[n*48+2]  = log2;
    cus_a[n*48+3]  = int'(c.pred);
    cus_a[n*48+4]  = int'(c.part);
    cus_a[n*48+5]  = int'(c.merge_flag[0]);
    cus_a[n*48+6]  = int'(c.merge_flag[1]);
    cus_a[n*48+7]  = int'(c.merge_idx[0]);
    cus_a[n*48+8]  = int'(c.merge_idx[1]);
    cus_a[n*48+9]  = int'(c.mvp_flag[0]);
    cus_a[n*48+10] = int'(c.mvp_flag[1]);
    cus_a[n*48+11] = int'(c.mvd[0].x);
    cus_a[n*48+12] = int'(c.mvd[0].y);
    cus_a[n*48+13] = int'(c.mvd[1].x);
    cus_a[n*48+14] = int'(c.mvd[1].y);
    for (int j = 0; j < 4; j++) begin
      cus_a[n*48+15+j] = int'(c.prev_intra_flag[j]);
      cus_a[n*48+19+j] = int'(c.mpm_idx[j]);
      cus_a[n*48+23+j] = int'(c.rem_mode[j]);
      cus_a[n*48+27+j] = int'(c.luma_mode[j]);
      cus_a[n*48+34+j] = int'(c.cbf_luma[j]);
    end
    cus_a[n*48+31] = int'(c.chroma_pred_mode);
    cus_a[n*48+32] = int'(c.chroma_mode);
    cus_a[n*48+33] = int'(c.rqt_root_cbf);
    cus_a[n*48+38] = int'(c.cbf_cb);
    cus_a[n*48+39] = int'(c.cbf_cr);
    cus_a[n*48+40] = int'(c.qp_delta_coded);
    cus_a[n*48+41] = int'(c.qp_delta);
    cu_gen[n] = c;
  endtask

  task automatic gen_node(input int x8, input int y8, input int log2, input int ctu_x,
                          input int ctu_y);
    int x0;
    int y0;
    int size;
    int node_inside;
    x0   = ctu_x * 32 + x8 * 8;
    y0   = ctu_y * 32 + y8 * 8;
    size = 1 << log2;
    if (x0 >= int'(cfg.width) || y0 >= int'(cfg.height)) return;
    node_inside = (x0 + size <= int'(cfg.width)) && (y0 + size <= int'(cfg.height));
    if (guard_mode ? (log2 == guard_log2) : (log2 == 3 || (node_inside && rnd(3) == 0))) begin
      gen_cu(num_cu, x8, y8, log2, ctu_x, ctu_y);
      num_cu++;
    end else begin
      int h;
      h = 1 << (log2 - 4);
      gen_node(x8, y8, log2 - 1, ctu_x, ctu_y);
      gen_node(x8 + h, y8, log2 - 1, ctu_x, ctu_y);
      gen_node(x8, y8 + h, log2 - 1, ctu_x, ctu_y);
      gen_node(x8 + h, y8 + h, log2 - 1, ctu_x, ctu_y);
    end
  endtask

  // Directed SAO cases walk every pair of luma and chroma types, every edge
  // class, both ends of the band position and the largest offsets
  int sao_directed = 0;
  int sao_case = 0;
  int sao_seen_type[3][3];
  int sao_seen_class[4];
  int sao_seen_merge[2];
  int sao_seen_max = 0;

  function automatic int sao_offset(input int k, input int i, input sao_type_e t, input int cmax);
    int v;
    if (t == SaoOff) return 0;
    case ((k + i) % 4)
      0: v = cmax;
      1: v = 0;
      2: v = 1;
      default: v = cmax - 1 - (k % cmax);
    endcase
    if (t == SaoBand) return ((k / 4 + i) % 2 != 0) ? -v : v;
    return (i >= 2) ? -v : v;
  endfunction

  task automatic gen_sao(input int ctu_x, input int ctu_y, output sao_param_t s);
    int cmax;
    int k;
    s = '0;
    foreach (sao_a[i]) sao_a[i] = 0;
    if (!cfg.sao_en) return;
    cmax = (cfg.fmt == FmtP010) ? 31 : 7;
    k = sao_case;
    if (sao_directed) begin
      sao_case++;
      s.merge_left = (ctu_x > 0) && (k % 11 == 9);
      s.merge_up   = (ctu_y > 0) && (k % 11 == 10);
    end else begin
      s.merge_left = (ctu_x > 0) && rnd(4) == 0;
      s.merge_up   = (ctu_y > 0) && rnd(4) == 0;
    end
    for (int c = 0; c < 3; c++) begin
      sao_type_e t;
      if (c == 2) t = s.comp[1].type_idx;
      else if (sao_directed) t = sao_type_e'((c == 0) ? k % 3 : (k / 3) % 3);
      else t = sao_type_e'(rnd(3));
      s.comp[c].type_idx = t;
      if (sao_directed) begin
        s.comp[c].band_pos = 5'((k % 2 != 0) ? 31 - c : (k * 5 + c) % 32);
        s.comp[c].eo_class = 2'((k + c) % 4);
      end else begin
        s.comp[c].band_pos = 5'(rnd(32));
        s.comp[c].eo_class = 2'(rnd(4));
      end
      for (int i = 0; i < 4; i++) begin
        int v;
        if (sao_directed) begin
          v = sao_offset(k + c, i, t, cmax);
        end else begin
          v = rnd(cmax + 1);
          if (t == SaoBand) v = rnd(2) ? -v : v;
          if (t == SaoEdge && i >= 2) v = -v;
          if (t == SaoOff) v = 0;
        end
        s.comp[c].offset[i] = 6'(v);
      end
    end

    // The guard runs take the longest SAO syntax: no merge, band offsets of the largest magnitude
    if (guard_mode) begin
      s.merge_left = 1'b0;
      s.merge_up   = 1'b0;
      for (int c = 0; c < 3; c++) begin
        s.comp[c].type_idx = SaoBand;
        for (int i = 0; i < 4; i++) s.comp[c].offset[i] = 6'(rnd(2) ? -cmax : cmax);
      end
    end

    // What reaches the stream
    if (s.merge_left) sao_seen_merge[0]++;
    else if (s.merge_up) sao_seen_merge[1]++;
    else begin
      sao_seen_type[s.comp[0].type_idx][s.comp[1].type_idx]++;
      for (int c = 0; c < 2; c++) begin
        if (s.comp[c].type_idx == SaoEdge) sao_seen_class[s.comp[c].eo_class]++;
        for (int i = 0; i < 4; i++) begin
          if (s.comp[c].type_idx != SaoOff && (s.comp[c].offset[i] == 6'(cmax) ||
                                               s.comp[c].offset[i] == 6'(-cmax))) begin
            sao_seen_max++;
          end
        end
      end
    end
    sao_a[0] = int'(s.merge_left);
    sao_a[1] = int'(s.merge_up);
    for (int c = 0; c < 3; c++) begin
      sao_a[2+c*7+0] = int'(s.comp[c].type_idx);
      sao_a[2+c*7+1] = int'(s.comp[c].band_pos);
      sao_a[2+c*7+2] = int'(s.comp[c].eo_class);
      for (int i = 0; i < 4; i++) sao_a[2+c*7+3+i] = int'($signed(s.comp[c].offset[i]));
    end
  endtask

  // Idle cycles of one coded block: its sub-block scan, the last-position
  // search and two per processed sub-block (the coded ones and sub-block 0)
  function automatic int block_idle(input int comp, input int x0, input int y0, input int log2);
    int side;
    int sbs;
    int processed;
    side = 1 << (log2 - 2);
    sbs = side * side;
    processed = 0;
    for (int sy = 0; sy < side; sy++) begin
      for (int sx = 0; sx < side; sx++) begin
        bit nz;
        nz = 0;
        /* verilator unroll_disable */
        for (int i = 0; i < 16; i++) begin
          int x;
          int y;
          x = x0 + sx * 4 + i % 4;
          y = y0 + sy * 4 + i / 4;
          if (comp == 0) nz |= (coef_a[y*32+x] != 0);
          else nz |= (coef_a[1024+(comp-1)*256+y*16+x] != 0);
        end
        if (nz || (sx == 0 && sy == 0)) processed++;
      end
    end
    return sbs + ((sbs == 1) ? 2 : 6) + 1 + 2 * processed;
  endfunction

  function automatic bit block_coded(input int comp, input int x0, input int y0, input int log2);
    for (int y = y0; y < y0 + (1 << log2); y++) begin
      for (int x = x0; x < x0 + (1 << log2); x++) begin
        if (comp == 0 && coef_a[y*32+x] != 0) return 1;
        if (comp != 0 && coef_a[1024+(comp-1)*256+y*16+x] != 0) return 1;
      end
    end
    return 0;
  endfunction

  // Bound on the binarizer's idle cycles in a CTU, as given in the entropy
  // coding document, and the bin guard's charge for its blocks
  int guard_blocks;
  string block_notes[$];
  string scan_names[3] = '{"diagonal", "horizontal", "vertical"};
  string comp_names[3] = '{"Y", "Cb", "Cr"};

  // Charge of a coded block, noted for the report of a CTU over its bound
  function automatic int charge_block(input int comp, input int x0, input int y0, input int log2,
                                      input int scan);
    int charge;
    int n;
    int top;
    charge = guard_block(comp, x0, y0, log2, scan);
    n = 0;
    top = 0;
    for (int j = 0; j < (16 << (2 * (log2 - 2))); j++) begin
      if (scan_level[j] != 0) n++;
      if (scan_level[j] > top) top = scan_level[j];
      if (-scan_level[j] > top) top = -scan_level[j];
    end
    block_notes.push_back($sformatf(
                          "%s %0dx%0d at %0d,%0d, %s scan: %0d levels, largest %0d, charge %0d",
                          comp_names[comp],
                          1 << log2,
                          1 << log2,
                          x0,
                          y0,
                          scan_names[scan],
                          n,
                          top,
                          charge
                          ));
    return charge;
  endfunction

  function automatic int idle_bound(input int n);
    int bound;
    bound = 1 + (cfg.sao_en ? 19 : 0);
    guard_blocks = 0;
    block_notes.delete();
    for (int i = 0; i < n; i++) begin
      cu_syn_t c;
      int log2;
      int x;
      int y;
      bit intra;
      bit split;
      c = cu_gen[i];
      log2 = int'(c.log2_size);
      x = int'(c.x8) * 8;
      y = int'(c.y8) * 8;
      intra = (c.pred == PredIntra);
      bound += 2;
      if (intra) begin
        bound += (c.part == PartNxN) ? 4 : 1;
      end else if (c.pred == PredSkip) begin
        bound += 1;
      end else begin
        for (int p = 0; p < ((c.part == Part2Nx2N) ? 1 : 2); p++) bound += c.merge_flag[p] ? 1 : 4;
        if (c.part == Part2Nx2N && c.merge_flag[0]) bound += 1;
      end
      if (c.pred == PredSkip || (!intra && !c.rqt_root_cbf && !(c.part == Part2Nx2N &&
                                                               c.merge_flag[0]))) begin
        continue;
      end
      bound += 2;
      split = intra ? (c.part == PartNxN) : (c.part != Part2Nx2N);
      if (!split) begin
        bound += 2;
        if (block_coded(0, x, y, log2)) begin
          bound += 2 + block_idle(0, x, y, log2);
          guard_blocks += charge_block(0, x, y, log2, luma_scan(c, 0, log2));
        end
        /* verilator unroll_disable */
        for (int comp = 1; comp < 3; comp++) begin
          if (block_coded(comp, x / 2, y / 2, log2 - 1)) begin
            bound += 2 + block_idle(comp, x / 2, y / 2, log2 - 1);
            guard_blocks += charge_block(comp, x / 2, y / 2, log2 - 1, chroma_scan(c, log2 - 1));
          end
        end
      end else begin
        int h;
        h = 1 << (log2 - 1);
        /* verilator unroll_disable */
        for (int t = 0; t < 4; t++) begin
          int tx;
          int ty;
          tx = x + (t % 2) * h;
          ty = y + (t / 2) * h;
          bound += 1;
          if (block_coded(0, tx, ty, log2 - 1)) begin
            bound += 2 + block_idle(0, tx, ty, log2 - 1);
            guard_blocks += charge_block(0, tx, ty, log2 - 1, luma_scan(c, t, log2 - 1));
          end
          if (log2 == 3) begin
            if (t == 3) begin
              /* verilator unroll_disable */
              for (int comp = 1; comp < 3; comp++) begin
                if (block_coded(comp, x / 2, y / 2, 2)) begin
                  bound += 2 + block_idle(comp, x / 2, y / 2, 2);
                  guard_blocks += charge_block(comp, x / 2, y / 2, 2, chroma_scan(c, 2));
                end
              end
            end
          end else begin
            bound += 2;
            /* verilator unroll_disable */
            for (int comp = 1; comp < 3; comp++) begin
              if (block_coded(comp, tx / 2, ty / 2, log2 - 2)) begin
                bound += 2 + block_idle(comp, tx / 2, ty / 2, log2 - 2);
                guard_blocks += charge_block(comp, tx / 2, ty / 2, log2 - 2,
                                             chroma_scan(c, log2 - 2));
              end
            end
          end
        end
      end
    end
    return bound;
  endfunction

  // One picture through the unit, slot by slot
  int ctu_count = 0;
  int au_expected[$];
  int rows_expected = 0;
  int max_cycles = 0;
  int max_excess = 0;
  bit measure_excess = 0;
  int cmds_at_start = 0;
  int idle_at_start = 0;
  int max_tail = 0;
  int min_idle_slack = 1 << 30;
  int guard_ctus = 0;
  int min_guard_slack = 1 << 30;
  int max_reserve_used = -(1 << 30);
  int waits_at_start = 0;
  int slowed_ctus = 0;
  int slowed_over = 0;

  // Reserve of a CTU by its place in its row, picture type, format and SAO
  function automatic int guard_reserve(input int ctu_x, input int ctu_y);
    int start;
    int sao;
    int tail;
    if (ctu_x != 0) start = 2;
    else if (ctu_y != 0) start = 30;
    else start = (cfg.slice_type == SliceI) ? 210 : 144;
    sao  = !cfg.sao_en ? 0 : (cfg.fmt == FmtP010) ? 125 : 53;
    tail = (ctu_x == int'(cfg.ctu_cols) - 1) ? 9 : 3;
    return start + sao + 7 + tail + GuardMargin;
  endfunction

  // Margins of the bin guard's bound by content, and by picture type and place of the CTU
  // Kind: content (guard CTUs of 8x8, 16x16 or 32x32 CUs, or random), format and SAO
  // Strings are assigned one by one, because a choice between literals of different lengths
  // is padded to the longer one.
  function automatic string kind_name(input int kind);
    string name;
    case (kind / 4)
      0: name = "guard, 16 CUs of 8x8, ";
      1: name = "guard, 4 CUs of 16x16, ";
      2: name = "guard, 1 CU of 32x32, ";
      default: name = "random, ";
    endcase
    if (kind % 4 >= 2) name = {name, "Main 10"};
    else name = {name, "Main"};
    if (kind / 4 != 3 && kind % 4 >= 2) name = {name, " at QP -12"};
    if (kind / 4 != 3 && kind % 4 < 2) name = {name, " at QP 0"};
    if (kind % 2 != 0) name = {name, ", SAO on"};
    else name = {name, ", SAO off"};
    return name;
  endfunction

  string place_names[8] = '{
      "IDR, row 0, first CTU",
      "IDR, row 0, later CTU",
      "IDR, later row, first CTU",
      "IDR, later row, later CTU",
      "P, row 0, first CTU",
      "P, row 0, later CTU",
      "P, later row, first CTU",
      "P, later row, later CTU"
  };
  int margin_ctus[16][8];
  int margin_worst[16][8];
  int margin_cycles[16][8];
  int margin_bound[16][8];
  int margin_reserve[16][8];
  int beyond_worst[16][8];
  int beyond_reserve[16][8];

  task automatic run_picture(input int idr, input int poc, input int stop_at = -1,
                             input int hard = 0, input int stop_wait = -1);
    int cfg_a[14];
    int cols;
    int rows;
    int expected_bits;
    int cycles;
    int idle;
    int bound;
    ctu_token_t t;
    sao_param_t s;
    cfg.idr = 1'(idr);
    cfg.slice_type = idr ? SliceI : SliceP;
    cfg.poc = PocW'(poc);
    cols = int'(cfg.ctu_cols);
    rows = int'(cfg.ctu_rows);
    cfg_a = '{
        int'(cfg.width),
        int'(cfg.height),
        int'(cfg.fmt == FmtP010),
        idr,
        !idr,
        poc,
        int'(cfg.init_qp),
        int'(cfg.sao_en),
        int'(cfg.dbk_en),
        int'(cfg.amp_en),
        int'(cfg.tmvp_en),
        int'(cfg.qg_depth),
        int'(cfg.conf_right),
        int'(cfg.conf_bottom)
    };
    model_frame(cfg_a);
    au_expected.push_back(model_stream_len());
    for (int y = 0; y < rows; y++) begin
      for (int x = 0; x < cols; x++) begin
        int bank;
        bank = ctu_count % 3;
        foreach (coef_a[i]) coef_a[i] = 0;
        foreach (cus_a[i]) cus_a[i] = 0;
        num_cu = 0;
        guard_used = 0;
        guard_reserve_now = guard_reserve(x, y);
        if (guard_mode) begin
          guard_ctu_pattern = guard_ctu_count % 8;
          guard_ctu_count++;
        end
        gen_node(0, 0, 5, x, y);
        gen_sao(x, y, s);
        info_a = '{x, y, num_cu};
        expected_bits = model_ctu(info_a, sao_a, cus_a, coef_a);
        if (guard_mode) begin
          int stats[6];
          model_resid_stats(stats);
          foreach (stats[i]) guard_stats[i] += stats[i];
        end

        // The model derives the intra modes as a decoder does, and the scans follow them
        for (int i = 0; i < num_cu; i++) begin
          for (int j = 0; j < 4; j++) begin
            if (cu_gen[i].pred == PredIntra && (j == 0 || cu_gen[i].part == PartNxN)) begin
              if (guard_mode && int'(cu_gen[i].luma_mode[j]) != cus_a[i*48+27+j]) begin
                fail($sformatf("CTU %0d,%0d CU %0d: the guard took luma mode %0d, the model %0d",
                               x, y, i, cu_gen[i].luma_mode[j], cus_a[i*48+27+j]));
              end
              cu_gen[i].luma_mode[j] = 6'(cus_a[i*48+27+j]);
            end
          end
          if (guard_mode && cu_gen[i].chroma_mode != 6'(cus_a[i*48+32])) begin
            fail($sformatf("CTU %0d,%0d CU %0d: the guard took chroma mode %0d, the model %0d", x,
                           y, i, cu_gen[i].chroma_mode, cus_a[i*48+32]));
          end
          if (cu_gen[i].pred == PredIntra) cu_gen[i].chroma_mode = 6'(cus_a[i*48+32]);
          cu_mem[bank][i] = cu_gen[i];
        end
        coef_mem[bank] = coef_a;
        ctu_syn[bank].num_cu = 5'(num_cu);
        sao_param[ctu_count%2] = s;
        t = '0;
        t.valid = 1'b1;
        t.ctu_x = CtuColW'(x);
        t.ctu_y = CtuRowW'(y);
        t.ctu_idx = CtuIdxW'(y * cols + x);
        t.row_first = (x == 0);
        t.row_last = (x == cols - 1);
        t.frame_first = (x == 0 && y == 0);
        t.frame_last = (x == cols - 1 && y == rows - 1);
        t.syn_bank = 2'(bank);
        t.sao_bank = 1'(ctu_count % 2);
        repeat (rnd(4)) @(posedge clk);
        tokens[4]  <= t;
        slot_start <= 1'b1;
        @(posedge clk);
        slot_start <= 1'b0;

        // Reset in the middle of this CTU, and leave the picture there
        if (ctu_count == stop_at) begin
          repeat ((stop_wait < 0) ? 1 + rnd(400) : stop_wait) @(posedge clk);
          apply_reset(hard);
          return;
        end
        cycles = 1;
        cmds_at_start = coder_cmds;
        idle_at_start = bin_idle;
        waits_at_start = coder_waits;
        while (!done) begin
          @(posedge clk);
          cycles++;
          if (cycles > 200000) begin
            fail("CTU did not finish");
            $display("TEST FAILED");
            $finish;
          end
        end
        if (cycles > max_cycles) max_cycles = cycles;
        if (measure_excess && y > 0 && cycles - (coder_cmds - cmds_at_start) > max_excess) begin
          max_excess = cycles - (coder_cmds - cmds_at_start);
        end
        idle  = bin_idle - idle_at_start;
        bound = idle_bound(num_cu);
        if (idle > bound) begin
          fail($sformatf("CTU %0d,%0d: %0d idle binarizer cycles, bound %0d", x, y, idle, bound));
        end
        if (bound - idle < min_idle_slack) min_idle_slack = bound - idle;

        // The bound assumes outputs that keep up, so slowed CTUs are only counted
        if (tready_percent != 100 || ring_reader_percent != 100) begin
          slowed_ctus++;
          if (cycles > guard_cu_cycles() * num_cu + guard_blocks + guard_reserve(x, y)) begin
            slowed_over++;
          end
        end

        // With both outputs at full rate the CTU must stay within the bin guard's bound
        if (tready_percent == 100 && ring_reader_percent == 100) begin
          int charge;
          int reserve;
          int guard_bound;
          int kind;
          int place;
          charge = guard_cu_cycles() * num_cu + guard_blocks;
          reserve = guard_reserve(x, y);
          guard_bound = charge + reserve;
          guard_ctus++;
          if (guard_mode && charge != guard_used) begin
            fail($sformatf("CTU %0d,%0d: the guard used %0d, its CUs and kept blocks charge %0d", x,
                           y, guard_used, charge));
          end
          kind = 4 * (guard_mode ? guard_log2 - 3 : 3) + 2 * int'(cfg.fmt == FmtP010) +
              int'(cfg.sao_en);
          place = 4 * int'(cfg.slice_type != SliceI) + 2 * int'(y > 0) + int'(x > 0);
          if (cycles > guard_bound) begin
            string sizes;
            sizes = "";
            for (int i = 0; i < num_cu; i++) begin
              sizes = {sizes, $sformatf(" %0d", 1 << int'(cu_gen[i].log2_size))};
              if (cu_gen[i].part == PartNxN) sizes = {sizes, " NxN"};
            end
            fail($sformatf("CTU %0d,%0d: %0d cycles, bin guard bound %0d", x, y, cycles,
                           guard_bound));
            $display("bin guard case: %s, %s, CTU %0d,%0d, CU sizes%s", kind_name(kind),
                     place_names[place], x, y, sizes);
            $display("bin guard case: CUs %0d, blocks %0d, Reserve %0d, bound %0d",
                     guard_cu_cycles() * num_cu, guard_blocks, reserve, guard_bound);
            $display("bin guard case: seen %0d cycles, %0d commands, %0d idle, %0d coder waits",
                     cycles, coder_cmds - cmds_at_start, bin_idle - idle_at_start,
                     coder_waits - waits_at_start);
            foreach (block_notes[i]) $display("bin guard case:   %s", block_notes[i]);
          end
          margin_ctus[kind][place]++;
          if (guard_bound - cycles < margin_worst[kind][place]) begin
            margin_worst[kind][place]  = guard_bound - cycles;
            margin_cycles[kind][place] = cycles;
            margin_bound[kind][place]  = guard_bound;
            margin_reserve[kind][place] = reserve;
          end
          if (guard_mode) begin
            pattern_ctus[guard_ctu_pattern]++;
            if (guard_bound - cycles < pattern_worst[guard_ctu_pattern]) begin
              pattern_worst[guard_ctu_pattern] = guard_bound - cycles;
            end
          end
          if (cycles - charge > beyond_worst[kind][place]) begin
            beyond_worst[kind][place]   = cycles - charge;
            beyond_reserve[kind][place] = reserve;
          end
          if (guard_bound - cycles < min_guard_slack) min_guard_slack = guard_bound - cycles;
          if (cycles - charge > max_reserve_used) max_reserve_used = cycles - charge;
          if (guard_mode) begin
            if (cycles > guard_max_cycles) guard_max_cycles = cycles;
            if (cycles > GuardBudget) begin
              fail($sformatf("CTU %0d,%0d: %0d cycles after the bin guard", x, y, cycles));
            end
          end
        end
        if (measure_excess && y > 0 && cycles - (coder_cmds - cmds_at_start) - idle > max_tail) begin
          max_tail = cycles - (coder_cmds - cmds_at_start) - idle;
        end
        if (!bits_valid || int'(bits.bits) != expected_bits || bits.ctu_idx != t.ctu_idx) begin
          fail($sformatf("CTU %0d,%0d: bits %0d, model %0d", x, y, bits.bits, expected_bits));
        end
        ctu_count++;
      end
      rows_expected++;
    end
  endtask

  // Soft reset (clear) or hard reset, with the memory side cleared as alr_fetch does
  task automatic apply_reset(input int hard);
    if (hard) begin
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
    end else begin
      clear <= 1'b1;
    end
    ring_sw_reset <= 1'b1;
    resp_delay.delete();
    req_queue.delete();
    beat_queue.delete();
    @(posedge clk);
    clear <= 1'b0;
    rst_n <= 1'b1;
    ring_sw_reset <= 1'b0;

    // The unit's own synchronizer lets its reset go two edges after rst_ni
    if (hard) repeat (2) @(posedge clk);
  endtask

  task automatic set_picture(input int width, input int height, input int main10, input int sao_en,
                             input int amp_en, input int qg_depth);
    cfg = '0;
    cfg.width = PicDimW'(width);
    cfg.height = PicDimW'(height);
    cfg.ctu_cols = CtuColW'((width + 31) / 32);
    cfg.ctu_rows = CtuRowW'((height + 31) / 32);
    cfg.conf_right = 8'((main10 != 0) ? 6 : 0);
    cfg.conf_bottom = 8'((main10 != 0) ? 2 : 0);
    cfg.fmt = main10 ? FmtP010 : FmtNv12;
    cfg.bit_depth = main10 ? 4'd10 : 4'd8;
    cfg.init_qp = 7'(20 + rnd(20));
    cfg.sao_en = 1'(sao_en);
    cfg.dbk_en = 1'(rnd(2));
    cfg.amp_en = 1'(amp_en);
    cfg.tmvp_en = 1'(rnd(2));
    cfg.qg_depth = 2'(qg_depth);
    cfg.stream_en = 1'b1;
    cfg.ring_en = 1'b1;
    cfg.ring_base = RingBase;
    cfg.ring_size = RingSize;
  endtask

  // With ring_cut set, the ring holds the model's bytes up to ring_cut and
  // then those from the second picture on
  task automatic check_stream(input int byte_base, input int nal_base, input int au_base,
                              input int ring_cut = -1);
    int len;
    byte unsigned ring_expected[$];
    len = model_stream_len();
    for (int i = 0; i < len; i++) begin
      if (ring_cut < 0 || i < ring_cut || i >= au_expected[1]) begin
        ring_expected.push_back(byte'(model_stream_byte(i)));
      end
    end
    if (axis_bytes.size() - byte_base != len) begin
      fail($sformatf("stream: %0d bytes, model %0d", axis_bytes.size() - byte_base, len));
    end
    for (int i = 0; i < len && byte_base + i < axis_bytes.size(); i++) begin
      if (axis_bytes[byte_base+i] != byte'(model_stream_byte(i))) begin
        fail($sformatf(
             "stream byte %0d is %02x, model %02x", i, axis_bytes[byte_base+i], model_stream_byte(i)
             ));
        break;
      end
    end
    if (axis_nal_ends.size() - nal_base != model_nal_count()) begin
      fail($sformatf(
           "stream: %0d tlast, model %0d NAL units",
           axis_nal_ends.size() - nal_base,
           model_nal_count()
           ));
    end else begin
      for (int i = 0; i < model_nal_count(); i++) begin
        if (axis_nal_ends[nal_base+i] - byte_base != model_nal_end(i)) begin
          fail($sformatf("tlast %0d misplaced", i));
        end
      end
    end
    if (ring_seen.size() != ring_expected.size()) begin
      fail($sformatf("ring reader saw %0d bytes of %0d", ring_seen.size(), ring_expected.size()));
    end
    for (int i = 0; i < ring_expected.size() && i < ring_seen.size(); i++) begin
      if (ring_seen[i] != ring_expected[i]) begin
        fail($sformatf("ring byte %0d is %02x, expected %02x", i, ring_seen[i], ring_expected[i]));
        break;
      end
    end
    if (axis_au_starts.size() - au_base != au_expected.size()) begin
      fail($sformatf(
           "%0d tuser beats for %0d pictures", axis_au_starts.size() - au_base, au_expected.size()
           ));
    end else begin
      foreach (au_expected[i]) begin
        if (axis_au_starts[au_base+i] - byte_base != au_expected[i]) begin
          fail($sformatf("tuser of picture %0d misplaced", i));
        end
      end
    end
  endtask

  // Waits until the unit and both outputs are empty
  task automatic drain();
    int guard;
    guard = 0;
    ring_reader_percent = 100;
    while ((!out_idle || tvalid || rdptr != wrptr) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) fail("outputs did not drain");
    repeat (50) @(posedge clk);
  endtask

  // A reset in mid-traffic, then at once a new IDR picture that must match the model.
  // With stall set, the stream port takes nothing until after the reset, so the
  // reset cuts the parameter sets and the first beat waits across it.
  task automatic reset_test(input int hard, input int stall = 0);
    int byte_base;
    int nal_base;
    int au_index;
    set_picture(88, 72, 0, 1, 1, 2);
    model_reset();
    au_expected.delete();
    if (stall) begin
      tready_percent = 0;
      repeat (2) @(posedge clk);
      run_picture(1, 0, ctu_count, hard, 3000);
      tready_percent = 100;
      repeat (50) @(posedge clk);
      tready_percent = 80;
    end else begin
      run_picture(1, 0, ctu_count + 1 + rnd(7), hard);
    end

    // The new picture starts in the first cycles after the reset
    au_index = axis_au_starts.size();
    ring_seen.delete();
    model_reset();
    au_expected.delete();
    ring_reader_percent = 30;
    set_picture(64, 40, 1, 1, 1, 1);
    run_picture(1, 0);
    run_picture(0, 1);
    drain();
    if (axis_au_starts.size() <= au_index) begin
      fail("no picture start after the reset");
      return;
    end
    byte_base = axis_au_starts[au_index];
    nal_base  = 0;
    while (nal_base < axis_nal_ends.size() && axis_nal_ends[nal_base] <= byte_base) nal_base++;
    if (!hard && byte_base != 0 && (nal_base == 0 || axis_nal_ends[nal_base-1] != byte_base)) begin
      fail("soft reset left a NAL unit open on the stream");
    end
    check_stream(byte_base, nal_base, au_index);
    $display("%s reset test%s: %0d bytes after the reset, %0d closing beats so far",
             hard ? "hard" : "soft", stall ? " with a held first beat" : "", model_stream_len(),
             close_beats);
  endtask

  // An error response on one ring line: the write pointer stops before that
  // line, the rest of the picture is dropped from the ring, and the next
  // picture, an IDR picture, follows in the ring from there
  task automatic ring_error_test();
    int au_index;
    int byte_base;
    int nal_base;
    drain();
    apply_reset(0);
    repeat (10) @(posedge clk);
    au_index  = axis_au_starts.size();
    byte_base = axis_bytes.size();
    nal_base  = axis_nal_ends.size();
    ring_seen.delete();
    model_reset();
    au_expected.delete();
    ring_errors = 0;
    written_at_error = -1;
    ring_reader_percent = 30;
    set_picture(64, 64, 0, 1, 1, 1);
    fail_resp = resp_count + 8 + rnd(16);
    run_picture(1, 0);
    run_picture(1, 0);
    drain();
    fail_resp = -1;
    if (ring_errors != 1)
      fail($sformatf("%0d ring errors reported for one error response", ring_errors));
    if (written_at_error < 0 || written_at_error >= au_expected[1]) begin
      fail($sformatf(
           "ring write pointer at %0d bytes when the error came, picture 2 at %0d",
           written_at_error,
           au_expected[1]
           ));
      return;
    end
    check_stream(byte_base, nal_base, au_index, written_at_error);
    $display("ring error test: ring cut after %0d bytes, picture 2 from byte %0d",
             written_at_error, au_expected[1]);
  endtask

  // A picture with a smaller ring restarts it: both pointers return to 0 at its
  // start, as alr_ctl returns RING_RDPTR, and the picture wraps in the new size
  task automatic ring_restart_test();
    int au_index;
    int byte_base;
    int nal_base;
    drain();
    if (wrptr == '0) fail("ring restart test: the old ring is empty at 0");
    au_index  = axis_au_starts.size();
    byte_base = axis_bytes.size();
    nal_base  = axis_nal_ends.size();
    ring_seen.delete();
    model_reset();
    au_expected.delete();
    ring_reader_percent = 30;
    set_picture(64, 64, 0, 1, 1, 1);
    cfg.ring_size = RingSize / 2;
    cfg.ring_restart = 1'b1;
    ring_size_now = RingSize / 2;
    ring_sw_reset <= 1'b1;
    @(posedge clk);
    ring_sw_reset <= 1'b0;
    @(posedge clk);
    if (wrptr != '0) fail("write pointer not at 0 after the ring restart");
    run_picture(1, 0);
    run_picture(0, 1);
    drain();
    if (au_expected[1] <= ring_size_now) fail("ring restart test: the ring did not wrap");
    check_stream(byte_base, nal_base, au_index);
    $display("ring restart test: %0d bytes through a %0d-byte ring", model_stream_len(),
             ring_size_now);
  endtask

  // Decodes the stream with ffmpeg; a missing ffmpeg or directory fails the test
  task automatic decode_check();
    int fd;
    int status;
    string dir;
    string name;
    if (!$value$plusargs("stream_dir=%s", dir)) dir = "build";
    void'($system({"mkdir -p ", dir}));
    name = {dir, "/cabac_unit_stream.hevc"};
    fd   = $fopen(name, "wb");
    if (fd == 0) begin
      fail({"cannot write ", name});
      return;
    end
    foreach (axis_bytes[i]) $fwrite(fd, "%c", axis_bytes[i]);
    $fclose(fd);
    status = $system(
        {
          "ffmpeg -hide_banner -loglevel error -xerror -err_detect explode -i ",
          name,
          " -f null - > ",
          dir,
          "/cabac_unit_ffmpeg.log 2>&1"
        }
    );
    if (status != 0) fail({"ffmpeg could not decode ", name});
    else $display("ffmpeg decoded the stream without error");
  endtask

  // Watchdog
  initial begin
    #(2.5 * 4000000);
    $display("ERROR: watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    init_scans();
    foreach (margin_worst[k, p]) begin
      margin_worst[k][p] = 1 << 30;
      beyond_worst[k][p] = -(1 << 30);
    end
    foreach (pattern_worst[i]) pattern_worst[i] = 1 << 30;

    // The example block of the bin guard's charge in the Mode decision document
    begin
      int example[6];
      example = '{5, 3, -2, -1, 1, 1};
      foreach (coef_a[i]) coef_a[i] = 0;
      foreach (example[n]) begin
        int x;
        int y;
        scan_xy(2, 0, n, x, y);
        coef_put(0, x, y, example[n]);
      end
      if (guard_block(0, 0, 0, 2, 0) != 29) begin
        fail($sformatf("bin guard charge %0d of the example block, not 29",
                       guard_block(0, 0, 0, 2, 0)));
      end
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Coder against the model
    for (int s = 0; s < 24; s++) begin
      ar_p_slice <= 1'(s % 2);
      ar_qp <= 7'(10 + (s * 7) % 42);
      @(posedge clk);
      arith_segment(200 + rnd(2000), s % 3 == 2);
      $display("coder segment %0d done at %0t", s, $time);
    end
    $display("coder test: longest FF run %0d bytes", ar_max_run);
    if (ar_max_run < 4) fail("coder test made no long run of outstanding bytes");

    // NAL packer
    nal_test(40);

    // Whole unit: 8-bit with SAO and AMP, then Main 10 with cropping
    model_reset();
    set_picture(88, 72, 0, 1, 1, 2);
    run_picture(1, 0);
    run_picture(0, 1);
    tready_percent = 50;
    ring_reader_percent = 8;
    run_picture(0, 2);
    set_picture(64, 40, 1, 0, 0, 1);
    tready_percent = 80;
    ring_reader_percent = 30;
    run_picture(1, 0);
    run_picture(0, 1);
    set_picture(40, 64, 1, 1, 1, 0);
    run_picture(1, 0);
    run_picture(0, 1);

    // Directed SAO cases in 8 and 10 bits, twelve CTUs a picture
    sao_directed = 1;
    set_picture(128, 96, 0, 1, 0, 1);
    run_picture(1, 0);
    run_picture(0, 1);
    set_picture(128, 96, 1, 1, 0, 1);
    run_picture(1, 0);
    run_picture(0, 1);
    sao_directed = 0;
    for (int l = 0; l < 3; l++) begin
      for (int c = 0; c < 3; c++) begin
        if (sao_seen_type[l][c] == 0)
          fail($sformatf("SAO luma type %0d with chroma type %0d unseen", l, c));
      end
    end
    foreach (sao_seen_class[e]) begin
      if (sao_seen_class[e] == 0) fail($sformatf("SAO edge class %0d unseen", e));
    end
    if (sao_seen_merge[0] == 0 || sao_seen_merge[1] == 0) fail("an SAO merge was not coded");
    if (sao_seen_max == 0) fail("no SAO offset at the largest magnitude");
    $display("SAO cases: %0d merge left, %0d merge up, %0d offsets at the largest magnitude",
             sao_seen_merge[0], sao_seen_merge[1], sao_seen_max);

    // Bin guard worst case at full output rate: dense levels in every block of
    // sixteen 8x8 CUs, four 16x16 CUs or one 32x32 CU, Main and Main 10, with and without SAO
    tready_percent = 100;
    ring_reader_percent = 100;
    guard_mode = 1;
    for (int m = 0; m < 2; m++) begin
      for (int sao = 1; sao >= 0; sao--) begin
        set_picture(96, 64, m, sao, 0, 2);
        cfg.init_qp = 7'(m ? -12 : 0);
        for (int l = 3; l <= 5; l++) begin
          guard_log2 = l;
          for (int r = 0; r < 2; r++) begin
            run_picture(1, 0);
            run_picture(0, 1);
          end
        end
      end

      // A picture one CTU wide, whose CTUs take the largest Reserve
      set_picture(32, 64, m, 1, 0, 2);
      cfg.init_qp = 7'(m ? -12 : 0);
      for (int l = 3; l <= 5; l++) begin
        guard_log2 = l;
        run_picture(1, 0);
        run_picture(0, 1);
      end
    end
    guard_mode = 0;
    $display("bin guard test: longest CTU %0d cycles, %0d blocks kept (%0d cut), %0d dropped",
             guard_max_cycles, guard_kept, guard_cut, guard_dropped);
    $display("bin guard test: blocks by level pattern %0d, %0d, %0d, %0d, %0d, %0d, %0d",
             guard_patterns[0], guard_patterns[1], guard_patterns[2], guard_patterns[3],
             guard_patterns[4], guard_patterns[5], guard_patterns[6]);
    $display("bin guard test: kept blocks in diagonal, horizontal, vertical scan %0d, %0d, %0d",
             guard_stats[0], guard_stats[1], guard_stats[2]);
    $display("bin guard test: %0d remaining levels coded with Rice parameter 4", guard_stats[3]);
    $display("bin guard test: %0d sub-blocks with more than eight levels", guard_stats[4]);
    $display("bin guard test: %0d blocks with sub-block 0 empty", guard_stats[5]);
    foreach (pattern_ctus[i]) begin
      $display("bin guard test: level pattern %0d in %0d CTUs, least margin %0d", i,
               pattern_ctus[i], pattern_worst[i]);
    end
    if (guard_dropped == 0) fail("the bin guard worst case dropped no block");
    if (guard_cut == 0) fail("the bin guard worst case cut no block to fit");
    foreach (guard_stats[i]) begin
      if (guard_stats[i] == 0) fail({"the bin guard worst case coded no ", stat_names[i]});
    end
    tready_percent = 80;
    ring_reader_percent = 30;

    // Outputs at full rate, to see the binarizer's own cycles outside row 0,
    // whose first CTU also initializes the contexts
    tready_percent = 100;
    ring_reader_percent = 100;
    set_picture(96, 96, 1, 1, 1, 2);
    run_picture(1, 0);
    run_picture(0, 1);
    set_picture(96, 64, 0, 0, 1, 2);
    run_picture(1, 0);
    run_picture(0, 1);
    set_picture(64, 128, 0, 1, 1, 2);
    tready_percent = 100;
    ring_reader_percent = 100;
    run_picture(1, 0);
    measure_excess = 1;
    run_picture(0, 1);
    measure_excess = 0;
    tready_percent = 80;
    drain();
    check_stream(0, 0, 0);
    if (rows_done != rows_expected)
      fail($sformatf("%0d row_done pulses for %0d rows", rows_done, rows_expected));
    $display("unit test: %0d CTUs, %0d bytes, longest CTU %0d cycles", ctu_count,
             model_stream_len(), max_cycles);
    $display("unit test: at most %0d cycles of a CTU outside row 0 beyond its coder commands",
             max_excess);
    $display("unit test: at most %0d of them beyond the binarizer's idle cycles", max_tail);
    $display("unit test: idle bound met with at least %0d cycles to spare", min_idle_slack);
    $display("unit test: %0d CTUs at full output rate against the bin guard bound, %0d to spare",
             guard_ctus, min_guard_slack);
    $display("unit test: at most %0d cycles of a CTU beyond its CU and block charges",
             max_reserve_used);
    $display("unit test: %0d of %0d CTUs with slowed outputs took longer than the bound",
             slowed_over, slowed_ctus);
    foreach (margin_ctus[k, p]) begin
      if (margin_ctus[k][p] == 0) continue;
      $display("bin guard margin: %s, %s: %0d CTUs, least %0d (%0d cycles, bound %0d, Reserve %0d)",
               kind_name(k), place_names[p], margin_ctus[k][p], margin_worst[k][p],
               margin_cycles[k][p], margin_bound[k][p], margin_reserve[k][p]);
      $display("bin guard margin: %s, %s: at most %0d over the CU and block charges (Reserve %0d)",
               kind_name(k), place_names[p], beyond_worst[k][p], beyond_reserve[k][p]);
    end
    if (guard_ctus == 0) fail("no CTU was checked against the bin guard charge");
    $display("unit test: %0d chroma blocks in children of split 16x16 and 32x32 CUs",
             child_chroma_blocks);
    if (child_chroma_blocks == 0) fail("no child chroma block of a split CU was coded");
    decode_check();

    // Resets in mid-traffic
    reset_test(0);
    reset_test(0, 1);
    reset_test(1);
    ring_error_test();
    ring_restart_test();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
