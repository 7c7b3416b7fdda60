// AXI4 port stage of alr_fetch. It owns the channel registers and the counts
// of outstanding bursts, so it keeps running through a soft reset: it finishes
// every write burst it has issued with zero strobes, absorbs every read beat
// and write response still owed, and holds new requests until both counts are
// back to zero.
`include "alr_assert.svh"

module alr_fetch_axi
  import alr_pkg::*;
  import alr_fetch_pkg::*;
#(
    parameter int unsigned MaxWrites = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Reads from the sequencer, beats to the unpacker
    input  logic                    rd_req_valid_i,
    output logic                    rd_req_ready_o,
    input  axi_req_t                rd_req_i,
    output logic                    rd_beat_valid_o,
    input  logic                    rd_beat_ready_i,
    output logic     [AxiDataW-1:0] rd_beat_o,

    // Writes from the arbiter
    input  logic         wr_req_valid_i,
    output logic         wr_req_ready_o,
    input  axi_req_t     wr_req_i,
    input  logic         wr_beat_valid_i,
    output logic         wr_beat_ready_o,
    input  mem_wr_beat_t wr_beat_i,
    output logic         wr_beat_last_o,
    output logic         wr_resp_valid_o,
    output logic         wr_resp_err_o,

    // AXI4 master
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [ AxiLenW-1:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [ AxiLenW-1:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    output logic drain_o,
    output logic wr_busy_o,
    output logic rd_err_o,
    output logic wr_err_o
);

  localparam int unsigned ReadCntW = $clog2(AxiMaxReads + 1);
  localparam int unsigned WriteCntW = $clog2(MaxWrites + 1);
  localparam logic [2:0] BeatSize = 3'($clog2(AxiStrbW));
  localparam logic [3:0] CacheModifiable = 4'b0011;

  logic                 live_q;
  logic                 drain_q;
  logic [ ReadCntW-1:0] rd_out_q;
  logic [WriteCntW-1:0] wr_out_q;

  // Ports stay closed until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Read address
  logic                ar_load;
  logic                ar_valid_q;
  logic [AxiAddrW-1:0] ar_addr_q;
  logic [         3:0] ar_len_q;
  logic                r_done;

  assign rd_req_ready_o = live_q && !drain_q && !clear_i &&
                          (!ar_valid_q || m_axi_arready_i) &&
                          (rd_out_q != ReadCntW'(AxiMaxReads));
  assign ar_load = rd_req_valid_i && rd_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_addr_q  <= rd_req_i.addr;
      ar_len_q   <= rd_req_i.len;
    end else if (m_axi_arready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  // Read data, dropped while draining
  logic r_push_ready;
  logic [1:0] r_count;
  logic r_take;

  assign m_axi_rready_o = live_q && (drain_q || clear_i || r_push_ready);
  assign r_take = m_axi_rvalid_i && m_axi_rready_o;
  assign r_done = r_take && m_axi_rlast_i;

  alr_fifo #(
      .Width(AxiDataW),
      .Depth(2)
  ) u_r_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(m_axi_rvalid_i && live_q && !drain_q && !clear_i),
      .push_ready_o(r_push_ready),
      .push_data_i (m_axi_rdata_i),
      .pop_valid_o (rd_beat_valid_o),
      .pop_ready_i (rd_beat_ready_i),
      .pop_data_o  (rd_beat_o),
      .count_o     (r_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q <= '0;
    end else begin
      case ({
        ar_load, r_done
      })
        2'b10:   rd_out_q <= rd_out_q + 1'b1;
        2'b01:   rd_out_q <= rd_out_q - 1'b1;
        default: rd_out_q <= rd_out_q;
      endcase
    end
  end

  // Write address, and the beats owed per issued burst
  logic                 aw_load;
  logic                 aw_valid_q;
  logic [ AxiAddrW-1:0] aw_addr_q;
  logic [          3:0] aw_len_q;
  logic                 owed_push_ready;
  logic                 owed_valid;
  logic [          3:0] owed_len;
  logic [WriteCntW-1:0] owed_count;
  logic                 w_load;
  logic                 w_last;
  logic                 w_valid_q;
  logic [          3:0] w_count_q;
  logic                 b_take;

  assign wr_req_ready_o = live_q && !drain_q && !clear_i &&
                          (!aw_valid_q || m_axi_awready_i) && owed_push_ready &&
                          (wr_out_q != WriteCntW'(MaxWrites));
  assign aw_load = wr_req_valid_i && wr_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= wr_req_i.addr;
      aw_len_q   <= wr_req_i.len;
    end else if (m_axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  // Never cleared by the soft reset: these beats are owed to the interconnect
  alr_fifo #(
      .Width(4),
      .Depth(MaxWrites)
  ) u_owed_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(aw_load),
      .push_ready_o(owed_push_ready),
      .push_data_i (wr_req_i.len),
      .pop_valid_o (owed_valid),
      .pop_ready_i (w_load && w_last),
      .pop_data_o  (owed_len),
      .count_o     (owed_count)
  );

  // Write data, zero strobes while draining
  logic w_blank;

  // The clear arrives one cycle after the soft reset takes effect, while
  // drain_q is still low. A beat loaded in that cycle must be blanked too.
  assign w_blank = drain_q || clear_i;
  assign w_last = (w_count_q == owed_len);
  assign wr_beat_last_o = w_last;
  assign wr_beat_ready_o = live_q && owed_valid && !w_blank && (!w_valid_q || m_axi_wready_i);
  assign w_load = live_q && owed_valid && (!w_valid_q || m_axi_wready_i) &&
                  (w_blank || wr_beat_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q     <= 1'b0;
      w_count_q     <= '0;
      m_axi_wdata_o <= '0;
      m_axi_wstrb_o <= '0;
      m_axi_wlast_o <= 1'b0;
    end else begin
      if (w_load) begin
        w_valid_q     <= 1'b1;
        m_axi_wdata_o <= w_blank ? '0 : wr_beat_i.data;
        m_axi_wstrb_o <= w_blank ? '0 : wr_beat_i.strb;
        m_axi_wlast_o <= w_last;
        w_count_q     <= w_last ? '0 : w_count_q + 1'b1;
      end else if (m_axi_wready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  // Write responses, not passed on while draining
  assign m_axi_bready_o = live_q;
  assign b_take = m_axi_bvalid_i && live_q;
  assign wr_resp_valid_o = b_take && !drain_q && !clear_i;
  assign wr_resp_err_o = m_axi_bresp_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_out_q <= '0;
    end else begin
      case ({
        aw_load, b_take
      })
        2'b10:   wr_out_q <= wr_out_q + 1'b1;
        2'b01:   wr_out_q <= wr_out_q - 1'b1;
        default: wr_out_q <= wr_out_q;
      endcase
    end
  end

  // Drain after a soft reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else if (clear_i) begin
      drain_q <= 1'b1;
    end else if ((rd_out_q == '0) && (wr_out_q == '0)) begin
      drain_q <= 1'b0;
    end
  end

  assign drain_o = drain_q;
  assign wr_busy_o = (wr_out_q != '0);
  assign rd_err_o = r_take && m_axi_rresp_i[1];
  assign wr_err_o = b_take && m_axi_bresp_i[1];

  // Channel outputs
  assign m_axi_arid_o = '0;
  assign m_axi_araddr_o = ar_addr_q;
  assign m_axi_arlen_o = AxiLenW'(ar_len_q);
  assign m_axi_arsize_o = BeatSize;
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_arcache_o = CacheModifiable;
  assign m_axi_arprot_o = '0;
  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = aw_addr_q;
  assign m_axi_awlen_o = AxiLenW'(aw_len_q);
  assign m_axi_awsize_o = BeatSize;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awcache_o = CacheModifiable;
  assign m_axi_awprot_o = '0;
  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_wvalid_o = w_valid_q;

  // Only one ID is used, so the returned IDs carry nothing
  logic unused_ids;
  logic unused_counts;
  assign unused_counts = ^{r_count, owed_count};
  assign unused_ids = ^{m_axi_rid_i, m_axi_bid_i, m_axi_rresp_i[0], m_axi_bresp_i[0], wr_beat_i.last};

  // Protocol
  `ALR_ASSERT_HANDSHAKE(ar_hs, m_axi_arvalid_o, m_axi_arready_i, {m_axi_araddr_o, m_axi_arlen_o})
  `ALR_ASSERT_HANDSHAKE(aw_hs, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awaddr_o, m_axi_awlen_o})
  `ALR_ASSERT_HANDSHAKE(w_hs, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                               m_axi_wlast_o})
  `ALR_ASSERT(ar_no_4k_cross,
              m_axi_arvalid_o |-> ({1'b0, m_axi_araddr_o[11:4]} + 9'(m_axi_arlen_o)) < 9'd256)
  `ALR_ASSERT(aw_no_4k_cross,
              m_axi_awvalid_o |-> ({1'b0, m_axi_awaddr_o[11:4]} + 9'(m_axi_awlen_o)) < 9'd256)
  `ALR_ASSERT(ar_aligned, m_axi_arvalid_o |-> (m_axi_araddr_o[3:0] == 4'd0))
  `ALR_ASSERT(aw_aligned, m_axi_awvalid_o |-> (m_axi_awaddr_o[3:0] == 4'd0))
  `ALR_ASSERT(rd_out_range, rd_out_q <= ReadCntW'(AxiMaxReads))
  `ALR_ASSERT(wr_out_range, wr_out_q <= WriteCntW'(MaxWrites))
  `ALR_ASSERT(r_not_unexpected, m_axi_rvalid_i |-> (rd_out_q != '0))
  `ALR_ASSERT(b_not_unexpected, m_axi_bvalid_i |-> (wr_out_q != '0))
  `ALR_ASSERT(no_new_read_in_drain, drain_q |-> !ar_load)
  `ALR_ASSERT(no_new_write_in_drain, drain_q |-> !aw_load)
  `ALR_ASSERT(drain_beats_blank, w_blank && w_load |=> (m_axi_wstrb_o == '0))
  `ALR_ASSERT(no_new_request_in_clear, clear_i |-> !ar_load && !aw_load)
  `ALR_ASSERT_KNOWN(axi_valids_known, {m_axi_arvalid_o, m_axi_awvalid_o, m_axi_wvalid_o,
                                       m_axi_rready_o, m_axi_bready_o})
  `ALR_COVER(cover_drain_with_reads, drain_q && (rd_out_q != '0))
  `ALR_COVER(cover_drain_with_writes, drain_q && w_valid_q && (m_axi_wstrb_o == '0))

endmodule
