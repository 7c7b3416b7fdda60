// Sparse AXI4 slave memory with random timing and injected error responses
`include "alr_assert.svh"

module alr_tb_axi_mem
  import alr_pkg::*;
  import alr_tb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [  AxiIdW-1:0] awid_i,
    input  logic [AxiAddrW-1:0] awaddr_i,
    input  logic [ AxiLenW-1:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic [AxiDataW-1:0] wdata_i,
    input  logic [AxiStrbW-1:0] wstrb_i,
    input  logic                wlast_i,
    input  logic                wvalid_i,
    output logic                wready_o,
    output logic [  AxiIdW-1:0] bid_o,
    output logic [         1:0] bresp_o,
    output logic                bvalid_o,
    input  logic                bready_i,
    input  logic [  AxiIdW-1:0] arid_i,
    input  logic [AxiAddrW-1:0] araddr_i,
    input  logic [ AxiLenW-1:0] arlen_i,
    input  logic [         2:0] arsize_i,
    input  logic [         1:0] arburst_i,
    input  logic                arvalid_i,
    output logic                arready_o,
    output logic [  AxiIdW-1:0] rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o,
    output logic                rvalid_o,
    input  logic                rready_i
);

  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BeatLog2 = $clog2(BeatBytes);
  localparam int unsigned WriteQueueDepth = 64;
  localparam int unsigned MaxReported = 10;

  typedef struct {
    logic [AxiIdW-1:0] id;
    longint unsigned   line;
    int                beats;
    longint            due;
  } burst_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } wbeat_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
    longint            due;
  } bresp_t;

  burst_t reads[$];
  burst_t writes[$];
  wbeat_t wbeats[$];
  bresp_t bresps[$];

  int reads_outstanding;
  int read_beat;
  int read_gap;
  int read_credit;
  bit read_paced;
  int write_beat;
  logic [1:0] write_response;
  int ar_delay;
  int aw_delay;
  int w_delay;
  int outside_reported;
  int source_reported;
  int max_reads_seen;
  longint read_bursts = 0;
  longint write_bursts = 0;
  logic [AxiIdW-1:0] first_arid;
  logic [AxiIdW-1:0] first_awid;
  bit have_arid;
  bit have_awid;

  function automatic int random_delay();
    return (cfg.resp_delay_max == 0) ? 0 : int'($urandom_range(cfg.resp_delay_max, 0));
  endfunction

  // Burst rules shared by both address channels
  function automatic void check_burst(string channel, logic [AxiAddrW-1:0] addr,
                                      logic [AxiLenW-1:0] len, logic [2:0] size, logic [1:0] burst);
    longint unsigned first = longint'(addr) & ~longint'(BeatBytes - 1);
    if (len >= AxiMaxBurst)
      tb_error($sformatf("%s burst of %0d beats at 0x%010h", channel, len + 1, addr));
    if (size != 3'(BeatLog2)) tb_error($sformatf("%s size %0d at 0x%010h", channel, size, addr));
    if (burst != AxiBurstIncr)
      tb_error($sformatf("%s burst type %0d at 0x%010h", channel, burst, addr));
    if ((first & 12'hFFF) + (longint'(len) + 1) * BeatBytes > 4096)
      tb_error($sformatf("%s burst at 0x%010h of %0d beats crosses 4 KB", channel, addr, len + 1));
  endfunction

  // With row sync, a source line may be read only after the pulse of its row
  function automatic void check_source_read(logic [AxiAddrW-1:0] addr, logic [AxiLenW-1:0] len);
    longint unsigned last = longint'(addr) + longint'(len) * BeatBytes;
    for (int buffer = 0; buffer < 2; buffer++) begin
      for (int plane = 0; plane < 2; plane++) begin
        region_e region = region_e'(int'(buffer ? RegionSrc1Y : RegionSrc0Y) + plane);
        longint unsigned base = region_base(region);
        longint line;
        if (last < base || last >= base + (longint'(1) << RegionLog2)) continue;
        line = longint'((last - base) / cfg.stride) * (plane ? 2 : 1);
        if (line >= src_lines_ready[buffer] && source_reported < MaxReported) begin
          tb_error($sformatf(
                   "read at 0x%010h reaches source line %0d of %s, only %0d lines are ready",
                   addr,
                   line,
                   region.name(),
                   src_lines_ready[buffer]
                   ));
          source_reported++;
        end
      end
    end
  endfunction

  // Requests, data and responses
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      bresps.delete();
      reads_outstanding = 0;
      read_beat = 0;
      read_gap = 0;
      read_credit = 0;
      write_beat = 0;
      write_response = AxiRespOkay;
      ar_delay = 0;
      aw_delay = 0;
      w_delay = 0;
      arready_o <= 1'b0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      rlast_o   <= 1'b0;
      rdata_o   <= '0;
      rresp_o   <= AxiRespOkay;
      rid_o     <= '0;
      bvalid_o  <= 1'b0;
      bresp_o   <= AxiRespOkay;
      bid_o     <= '0;
    end else begin
      // Read address
      if (arvalid_i && arready_o) begin
        burst_t request;
        check_burst("read", araddr_i, arlen_i, arsize_i, arburst_i);
        if (cfg.row_sync) check_source_read(araddr_i, arlen_i);
        if (reads_outstanding >= AxiMaxReads)
          tb_error($sformatf(
                   "read at 0x%010h is number %0d outstanding", araddr_i, reads_outstanding + 1));
        if (have_arid && arid_i != first_arid)
          tb_error($sformatf("read ID %0d after %0d", arid_i, first_arid));
        first_arid = arid_i;
        have_arid = 1;
        request.id = arid_i;
        request.line = longint'(araddr_i) >> BeatLog2;
        request.beats = int'(arlen_i) + 1;
        request.due = cycle + longint'($urandom_range(cfg.read_latency_max, cfg.read_latency_min));
        reads.push_back(request);
        read_bursts++;
        reads_outstanding++;
        if (reads_outstanding > max_reads_seen) max_reads_seen = reads_outstanding;
        ar_delay = random_delay();
      end else if (ar_delay > 0) begin
        ar_delay--;
      end
      arready_o <= (ar_delay == 0);

      // Read data, in order, with random gaps between beats, and at most
      // read_rate_beats beats in every read_rate_cycles cycles. The credit is
      // capped at one beat, so idle cycles never buy a faster burst later.
      if (read_credit < cfg.read_rate_cycles) read_credit += cfg.read_rate_beats;
      read_paced = (read_credit >= cfg.read_rate_cycles);
      if (rvalid_o && rready_i) begin
        read_beat++;
        if (read_beat == reads[0].beats) begin
          void'(reads.pop_front());
          reads_outstanding--;
          read_beat = 0;
        end
        read_gap = ($urandom_range(99, 0) < 25) ? random_delay() : 0;
      end else if (read_gap > 0 && !rvalid_o) begin
        read_gap--;
      end
      if (!(rvalid_o && !rready_i)) begin
        if (reads.size() != 0 && reads[0].due <= cycle && read_gap == 0 && read_paced) begin
          automatic longint unsigned line = reads[0].line + longint'(read_beat);
          automatic logic [1:0] response = memory.error_response(line, 1'b0);
          rvalid_o <= 1'b1;
          rid_o    <= reads[0].id;
          rlast_o  <= (read_beat == reads[0].beats - 1);
          rresp_o  <= response;
          rdata_o  <= (response != AxiRespOkay) ? {$urandom, $urandom, $urandom, $urandom} :
              memory.read_line(line);
          read_credit -= cfg.read_rate_cycles;
        end else begin
          rvalid_o <= 1'b0;
          rlast_o  <= 1'b0;
        end
      end

      // Write address
      if (awvalid_i && awready_o) begin
        burst_t request;
        check_burst("write", awaddr_i, awlen_i, awsize_i, awburst_i);
        if (have_awid && awid_i != first_awid)
          tb_error($sformatf("write ID %0d after %0d", awid_i, first_awid));
        first_awid = awid_i;
        have_awid = 1;
        request.id = awid_i;
        request.line = longint'(awaddr_i) >> BeatLog2;
        request.beats = int'(awlen_i) + 1;
        request.due = 0;
        writes.push_back(request);
        write_bursts++;
        aw_delay = random_delay();
      end else if (aw_delay > 0) begin
        aw_delay--;
      end
      awready_o <= (aw_delay == 0) && !write_stalled();

      // Write data, taken before or after its address
      if (wvalid_i && wready_o) begin
        wbeats.push_back('{data: wdata_i, strb: wstrb_i, last: wlast_i});
        w_delay = random_delay();
      end else if (w_delay > 0) begin
        w_delay--;
      end
      wready_o <= (w_delay == 0) && (wbeats.size() < WriteQueueDepth - 1) && !write_stalled() &&
          write_ready_drawn();

      // Commit beats whose address is known
      while (writes.size() != 0 && wbeats.size() != 0) begin
        automatic wbeat_t beat = wbeats.pop_front();
        automatic longint unsigned line = writes[0].line + longint'(write_beat);
        automatic logic [1:0] response = memory.error_response(line, 1'b1);
        automatic bit last = (write_beat == writes[0].beats - 1);
        bit [15:0] outside;
        if (beat.last != last)
          tb_error($sformatf(
                   "wlast %0d on beat %0d of %0d at 0x%010h",
                   beat.last,
                   write_beat + 1,
                   writes[0].beats,
                   writes[0].line << BeatLog2
                   ));
        outside = memory.outside_windows(line, beat.strb);
        if (outside != 0 && outside_reported < MaxReported) begin
          tb_error($sformatf(
                   "write outside the picture's reconstruction and motion field and the ring at 0x%010h strb %04h",
                   line << BeatLog2,
                   outside
                   ));
          outside_reported++;
        end
        if (response != AxiRespOkay) write_response = response;
        else memory.write_line(line, beat.data, beat.strb);
        write_beat++;

        // One response per burst, the error of the last beat that hit an error range
        if (last) begin
          bresps.push_back('{id: writes[0].id, resp: write_response,
                           due: cycle + 1 + longint'(random_delay())});
          void'(writes.pop_front());
          write_beat     = 0;
          write_response = AxiRespOkay;
        end
      end

      // Write responses, in order
      if (bvalid_o && bready_i) void'(bresps.pop_front());
      if (!(bvalid_o && !bready_i)) begin
        if (bresps.size() != 0 && bresps[0].due <= cycle && !write_stalled()) begin
          bvalid_o <= 1'b1;
          bid_o    <= bresps[0].id;
          bresp_o  <= bresps[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

  // No transfer is offered while the block is in reset
  // Checked from the third clock edge on. With random initial values an internal reset net can
  // start low, so its flops see no falling edge and only take their reset at the first clock edge.
  always @(posedge clk_i) begin
    if (!rst_ni && cycle > 2 && (arvalid_i || awvalid_i || wvalid_i))
      tb_error("memory request offered during reset");
  end

  // Master-side rules
  `ALR_ASSERT_KNOWN(axi_arvalid_known, arvalid_i)
  `ALR_ASSERT_KNOWN(axi_awvalid_known, awvalid_i)
  `ALR_ASSERT_KNOWN(axi_wvalid_known, wvalid_i)
  `ALR_ASSERT_KNOWN(axi_rready_known, rready_i)
  `ALR_ASSERT_KNOWN(axi_bready_known, bready_i)
  `ALR_ASSERT_HANDSHAKE(axi_ar, arvalid_i, arready_o, {arid_i, araddr_i, arlen_i, arsize_i,
                                                       arburst_i})
  `ALR_ASSERT_HANDSHAKE(axi_aw, awvalid_i, awready_o, {awid_i, awaddr_i, awlen_i, awsize_i,
                                                       awburst_i})
  `ALR_ASSERT_HANDSHAKE(axi_w, wvalid_i, wready_o, {wdata_i, wstrb_i, wlast_i})
  `ALR_ASSERT_KNOWN(axi_ar_payload_known, arvalid_i ? {araddr_i, arlen_i} : '0)
  `ALR_ASSERT_KNOWN(axi_aw_payload_known, awvalid_i ? {awaddr_i, awlen_i} : '0)
  `ALR_ASSERT_KNOWN(axi_w_payload_known, wvalid_i ? {wstrb_i, wlast_i} : '0)

  // Write-side timing
  // +wready_percent sets the share of cycles with WREADY high. +write_stalls=START:LENGTH,...
  // holds AWREADY and WREADY low and gives no write response over those cycles of the run.
  localparam int unsigned MaxStalls = 16;

  int wready_percent = 100;
  longint stall_start[$];
  longint stall_end[$];

  initial begin
    string text;
    void'($value$plusargs("wready_percent=%d", wready_percent));
    if ($value$plusargs("write_stalls=%s", text)) begin
      int from = 0;
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text[i] == ",") begin
          longint start;
          longint length;
          if ($sscanf(text.substr(from, i - 1), "%d:%d", start, length) != 2 || length <= 0)
            tb_error($sformatf("write stall '%s' not understood", text.substr(from, i - 1)));
          else begin
            stall_start.push_back(start);
            stall_end.push_back(start + length);
          end
          from = i + 1;
        end
      end
      if (stall_start.size() > MaxStalls) tb_error("more than 16 write stalls");
    end
  end

  function automatic bit write_stalled();
    foreach (stall_start[i]) if (cycle >= stall_start[i] && cycle < stall_end[i]) return 1;
    return 0;
  endfunction

  function automatic bit write_ready_drawn();
    if (wready_percent >= 100) return 1;
    return $urandom_range(99, 0) < wready_percent;
  endfunction

  // Memory port at a soft reset
  // Checked at falling edges, where every channel has settled, so a handshake is seen half a
  // cycle before the rising edge that takes it. A beat or request shown at the falling edge
  // right after the reset edge was presented from that edge and completes as usual. A write
  // beat first shown later, while a burst accepted by then still has beats to go, must carry
  // WSTRB zero, and no new request may show before every read beat and write response of the
  // earlier requests is back.
  longint falling_edges = 0;
  bit reset_pending = 0;
  bit clearing = 0;
  longint reset_index;
  longint w_first_shown;
  longint aw_first_shown;
  longint ar_first_shown;
  bit w_shown = 0;
  bit aw_shown = 0;
  bit ar_shown = 0;
  longint aw_taken = 0;
  longint ar_taken = 0;
  longint wlast_taken = 0;
  longint b_taken = 0;
  longint rlast_taken = 0;
  longint clear_writes;
  longint clear_reads;
  longint clear_writes_open;
  int strobe_reported = 0;
  int late_beats = 0;
  int request_reported = 0;

  // Called at the first rising edge after the reset edge
  function automatic void soft_reset_taken();
    reset_pending = 1;
  endfunction

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      reset_pending = 0;
      clearing = 0;
      w_shown = 0;
      aw_shown = 0;
      ar_shown = 0;
      aw_taken = 0;
      ar_taken = 0;
      wlast_taken = 0;
      b_taken = 0;
      rlast_taken = 0;
    end else begin
      falling_edges++;

      // The bursts that were accepted, or shown, at the falling edge after R
      if (reset_pending) begin
        reset_pending = 0;
        clearing = 1;
        reset_index = falling_edges - 1;
        clear_writes = aw_taken + longint'(aw_shown && aw_first_shown <= reset_index);
        clear_reads = ar_taken + longint'(ar_shown && ar_first_shown <= reset_index);
        clear_writes_open = clear_writes - wlast_taken;
        late_beats = 0;
      end

      // First showing of each request and beat
      if (awvalid_i && !aw_shown) begin
        aw_shown = 1;
        aw_first_shown = falling_edges;
        if (clearing && falling_edges > reset_index &&
            (b_taken < clear_writes || rlast_taken < clear_reads) &&
            request_reported < MaxReported) begin
          tb_error($sformatf(
                   "write request at 0x%010h issued after the soft reset with %0d write responses and %0d read bursts of earlier requests still to come",
                   awaddr_i,
                   clear_writes - b_taken,
                   clear_reads - rlast_taken
                   ));
          request_reported++;
        end
      end
      if (arvalid_i && !ar_shown) begin
        ar_shown = 1;
        ar_first_shown = falling_edges;
        if (clearing && falling_edges > reset_index &&
            (b_taken < clear_writes || rlast_taken < clear_reads) &&
            request_reported < MaxReported) begin
          tb_error($sformatf(
                   "read request at 0x%010h issued after the soft reset with %0d write responses and %0d read bursts of earlier requests still to come",
                   araddr_i,
                   clear_writes - b_taken,
                   clear_reads - rlast_taken
                   ));
          request_reported++;
        end
      end
      if (wvalid_i && !w_shown) begin
        w_shown = 1;
        w_first_shown = falling_edges;
      end

      // Handshakes at the next rising edge
      if (awvalid_i && awready_o) begin
        aw_shown = 0;
        aw_taken++;
      end
      if (arvalid_i && arready_o) begin
        ar_shown = 0;
        ar_taken++;
      end
      if (wvalid_i && wready_o) begin
        if (clearing && wlast_taken < clear_writes && w_first_shown > reset_index) late_beats++;
        if (clearing && wlast_taken < clear_writes && w_first_shown > reset_index &&
            wstrb_i != 0 && strobe_reported < MaxReported) begin
          tb_error($sformatf(
                   "write beat with WSTRB %04h first presented %0d cycles after the soft reset took effect, in a burst accepted before it",
                   wstrb_i,
                   w_first_shown - reset_index
                   ));
          strobe_reported++;
        end
        w_shown = 0;
        if (wlast_i) wlast_taken++;
      end
      if (bvalid_o && bready_i) b_taken++;
      if (rvalid_o && rready_i && rlast_o) rlast_taken++;
      if (clearing && wlast_taken >= clear_writes && b_taken >= clear_writes &&
          rlast_taken >= clear_reads) begin
        clearing = 0;
        tb_note($sformatf(
                "memory port clear after the soft reset: %0d write bursts had beats to go, %0d beats were first presented after the reset edge",
                clear_writes_open,
                late_beats
                ));
      end
    end
  end

endmodule
