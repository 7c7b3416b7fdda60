// alr_fetch against an AXI memory model and a model of the padded pictures
`timescale 1ns / 1ps
`include "alr_assert.svh"

module tb_fetch;

  import alr_pkg::*;

  localparam int unsigned Budget = 2400;
  localparam longint unsigned WriteRegion = 40'h70_0000;
  localparam longint unsigned ClientSpan = 40'h1_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int unsigned errors = 0;
  int unsigned seed = 1;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Device under test

  frame_cfg_t                  cfg;
  logic                        clear = 1'b0;
  logic                        frame_start = 1'b0;
  logic                        slot_start = 1'b0;
  token_vec_t                  tokens = '0;
  logic                        done;

  logic         [  AxiIdW-1:0] awid;
  logic         [AxiAddrW-1:0] awaddr;
  logic         [ AxiLenW-1:0] awlen;
  logic         [         2:0] awsize;
  logic         [         1:0] awburst;
  logic         [         3:0] awcache;
  logic         [         2:0] awprot;
  logic                        awvalid;
  logic                        awready = 1'b0;
  logic         [AxiDataW-1:0] wdata;
  logic         [AxiStrbW-1:0] wstrb;
  logic                        wlast;
  logic                        wvalid;
  logic                        wready = 1'b0;
  logic         [         1:0] bresp = '0;
  logic                        bvalid = 1'b0;
  logic                        bready;
  logic         [  AxiIdW-1:0] arid;
  logic         [AxiAddrW-1:0] araddr;
  logic         [ AxiLenW-1:0] arlen;
  logic         [         2:0] arsize;
  logic         [         1:0] arburst;
  logic         [         3:0] arcache;
  logic         [         2:0] arprot;
  logic                        arvalid;
  logic                        arready = 1'b0;
  logic         [AxiDataW-1:0] rdata = '0;
  logic         [         1:0] rresp = '0;
  logic                        rlast = 1'b0;
  logic                        rvalid = 1'b0;
  logic                        rready;

  logic                        src_s1_valid;
  src_row_t                    src_s1;
  logic                        md_rd_valid = 1'b0;
  src_rd_t                     md_rd = '0;
  logic                        md_data_valid;
  pix_row_t                    md_data;
  logic                        fme_rd_valid = 1'b0;
  src_rd_t                     fme_rd = '0;
  logic                        fme_data_valid;
  pix_row_t                    fme_data;
  logic                        lf_rd_valid = 1'b0;
  src_rd_t                     lf_rd = '0;
  logic                        lf_data_valid;
  pix_row_t                    lf_data;

  logic                        ringa_rd_valid = 1'b0;
  ringa_rd_t                   ringa_rd = '0;
  logic                        ringa_data_valid;
  ringa_seg_t                  ringa_data;
  logic                        ringa_release = 1'b0;
  logic                        ringb_rd_valid = 1'b0;
  ringb_rd_t                   ringb_rd = '0;
  logic                        ringb_data_valid;
  ringb_seg_t                  ringb_data;
  logic                        ringb_release = 1'b0;

  ctu_info_t                   info_s1;
  ctu_info_t                   info_s2;
  logic                        ime_valid = 1'b0;
  mv_t                         ime_mv = '0;

  logic         [         2:0] wc_req_valid = '0;
  logic         [         2:0] wc_req_ready;
  mem_wr_req_t  [         2:0] wc_req = '0;
  logic         [         2:0] wc_beat_valid = '0;
  logic         [         2:0] wc_beat_ready;
  mem_wr_beat_t [         2:0] wc_beat = '0;
  logic         [         2:0] wc_resp_valid;
  logic         [         2:0] wc_resp_err;

  logic                        wr_idle;
  logic                        rd_err;
  logic                        wr_err;

  alr_fetch u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .clear_i              (clear),
      .cfg_i                (cfg),
      .frame_start_i        (frame_start),
      .slot_start_i         (slot_start),
      .tokens_i             (tokens),
      .done_o               (done),
      .m_axi_awid_o         (awid),
      .m_axi_awaddr_o       (awaddr),
      .m_axi_awlen_o        (awlen),
      .m_axi_awsize_o       (awsize),
      .m_axi_awburst_o      (awburst),
      .m_axi_awcache_o      (awcache),
      .m_axi_awprot_o       (awprot),
      .m_axi_awvalid_o      (awvalid),
      .m_axi_awready_i      (awready),
      .m_axi_wdata_o        (wdata),
      .m_axi_wstrb_o        (wstrb),
      .m_axi_wlast_o        (wlast),
      .m_axi_wvalid_o       (wvalid),
      .m_axi_wready_i       (wready),
      .m_axi_bid_i          ('0),
      .m_axi_bresp_i        (bresp),
      .m_axi_bvalid_i       (bvalid),
      .m_axi_bready_o       (bready),
      .m_axi_arid_o         (arid),
      .m_axi_araddr_o       (araddr),
      .m_axi_arlen_o        (arlen),
      .m_axi_arsize_o       (arsize),
      .m_axi_arburst_o      (arburst),
      .m_axi_arcache_o      (arcache),
      .m_axi_arprot_o       (arprot),
      .m_axi_arvalid_o      (arvalid),
      .m_axi_arready_i      (arready),
      .m_axi_rid_i          ('0),
      .m_axi_rdata_i        (rdata),
      .m_axi_rresp_i        (rresp),
      .m_axi_rlast_i        (rlast),
      .m_axi_rvalid_i       (rvalid),
      .m_axi_rready_o       (rready),
      .src_s1_valid_o       (src_s1_valid),
      .src_s1_o             (src_s1),
      .src_md_rd_valid_i    (md_rd_valid),
      .src_md_rd_i          (md_rd),
      .src_md_data_valid_o  (md_data_valid),
      .src_md_data_o        (md_data),
      .src_fme_rd_valid_i   (fme_rd_valid),
      .src_fme_rd_i         (fme_rd),
      .src_fme_data_valid_o (fme_data_valid),
      .src_fme_data_o       (fme_data),
      .src_lf_rd_valid_i    (lf_rd_valid),
      .src_lf_rd_i          (lf_rd),
      .src_lf_data_valid_o  (lf_data_valid),
      .src_lf_data_o        (lf_data),
      .ringa_rd_valid_i     (ringa_rd_valid),
      .ringa_rd_i           (ringa_rd),
      .ringa_data_valid_o   (ringa_data_valid),
      .ringa_data_o         (ringa_data),
      .ringa_release_i      (ringa_release),
      .ringb_rd_valid_i     (ringb_rd_valid),
      .ringb_rd_i           (ringb_rd),
      .ringb_data_valid_o   (ringb_data_valid),
      .ringb_data_o         (ringb_data),
      .ringb_release_i      (ringb_release),
      .info_s1_o            (info_s1),
      .info_s2_o            (info_s2),
      .ime_res_valid_i      (ime_valid),
      .ime_ctu_mv_i         (ime_mv),
      .lf_wr_req_valid_i    (wc_req_valid[0]),
      .lf_wr_req_ready_o    (wc_req_ready[0]),
      .lf_wr_req_i          (wc_req[0]),
      .lf_wr_beat_valid_i   (wc_beat_valid[0]),
      .lf_wr_beat_ready_o   (wc_beat_ready[0]),
      .lf_wr_beat_i         (wc_beat[0]),
      .lf_wr_resp_valid_o   (wc_resp_valid[0]),
      .lf_wr_resp_err_o     (wc_resp_err[0]),
      .md_wr_req_valid_i    (wc_req_valid[1]),
      .md_wr_req_ready_o    (wc_req_ready[1]),
      .md_wr_req_i          (wc_req[1]),
      .md_wr_beat_valid_i   (wc_beat_valid[1]),
      .md_wr_beat_ready_o   (wc_beat_ready[1]),
      .md_wr_beat_i         (wc_beat[1]),
      .md_wr_resp_valid_o   (wc_resp_valid[1]),
      .md_wr_resp_err_o     (wc_resp_err[1]),
      .cabac_wr_req_valid_i (wc_req_valid[2]),
      .cabac_wr_req_ready_o (wc_req_ready[2]),
      .cabac_wr_req_i       (wc_req[2]),
      .cabac_wr_beat_valid_i(wc_beat_valid[2]),
      .cabac_wr_beat_ready_o(wc_beat_ready[2]),
      .cabac_wr_beat_i      (wc_beat[2]),
      .cabac_wr_resp_valid_o(wc_resp_valid[2]),
      .cabac_wr_resp_err_o  (wc_resp_err[2]),
      .wr_idle_o            (wr_idle),
      .rd_err_o             (rd_err),
      .wr_err_o             (wr_err)
  );

  // ---------------------------------------------------------------------------
  // Memory: unwritten bytes are a hash of the address, written ones are kept

  int unsigned picture_seed = 1;
  byte unsigned written[longint unsigned];

  function automatic byte unsigned mem_byte(input longint unsigned addr);
    int unsigned hash;
    if (written.exists(addr)) begin
      return written[addr];
    end
    hash = 32'(addr) * 32'h9E37_79B1 ^ picture_seed * 32'h85EB_CA77;
    hash = hash ^ (hash >> 15);
    hash = hash * 32'h2C1B_3C6D;
    return byte'(hash >> 17);
  endfunction

  function automatic logic [AxiDataW-1:0] mem_beat(input longint unsigned addr);
    logic [AxiDataW-1:0] beat;
    /* verilator unroll_disable */
    for (int i = 0; i < AxiStrbW; i++) begin
      beat[i*8+:8] = mem_byte(addr + longint'(i));
    end
    return beat;
  endfunction

  // Model knobs
  int unsigned lat_max = 150;
  bit          lat_fixed = 1'b0;
  int unsigned r_gap_pct = 0;
  int unsigned ar_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned b_delay_max = 0;
  int unsigned err_pct = 0;
  int unsigned model_rd_err = 0;
  int unsigned model_wr_err = 0;
  int unsigned dut_rd_err = 0;
  int unsigned dut_wr_err = 0;
  int unsigned reads_out = 0;
  int unsigned writes_out = 0;
  int unsigned max_reads_out = 0;
  int unsigned bursts_read = 0;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    longint unsigned ready;
    bit              err;
  } burst_t;

  burst_t      read_q     [$];
  burst_t      aw_q       [$];
  burst_t      b_q        [$];
  int unsigned r_beat = 0;
  int unsigned w_beat = 0;

  // Read side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q.delete();
      r_beat = 0;
      reads_out = 0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        burst_t burst;
        int unsigned latency;
        latency = lat_fixed ? lat_max : 1 + ($urandom % lat_max);
        burst.addr = araddr;
        burst.len = arlen;
        burst.ready = cycle + latency;
        burst.err = ($urandom % 100) < err_pct;
        if (arsize != 3'd4 || arburst != AxiBurstIncr || arlen > 15 ||
            (araddr[11:4] + arlen) > 255 || araddr[3:0] != 0) begin
          fail($sformatf("bad AR addr %h len %0d size %0d", araddr, arlen, arsize));
        end
        // Neither the reference nor its motion field is read in IDR pictures
        if (cfg.idr && araddr >= AxiAddrW'(cfg.ref_y_base) &&
            araddr < AxiAddrW'(cfg.ref_c_base + 40'(cfg.rec_stride) * 40'(cfg.height))) begin
          fail($sformatf("reference read at %h in an IDR picture", araddr));
        end
        if (cfg.idr && araddr >= AxiAddrW'(cfg.mv_rd_base) &&
            araddr < AxiAddrW'(cfg.mv_rd_base + 40'(cfg.mv_stride) * 40'((cfg.height + 15) / 16))) begin
          fail($sformatf("co-located motion read at %h in an IDR picture", araddr));
        end
        read_q.push_back(burst);
        reads_out++;
        bursts_read++;
        if (reads_out > max_reads_out) max_reads_out = reads_out;
        if (reads_out > AxiMaxReads) fail("more than 16 reads outstanding");
      end
      if (rvalid && rready) begin
        if (rresp != AxiRespOkay) model_rd_err++;
        if (rlast) begin
          void'(read_q.pop_front());
          r_beat = 0;
          reads_out--;
        end else begin
          r_beat++;
        end
      end
      arready <= ($urandom % 100) >= ar_stall_pct;
      if (rvalid && !rready) begin
        rvalid <= 1'b1;
      end else if (read_q.size() != 0 && cycle + 1 >= read_q[0].ready &&
                   ($urandom % 100) >= r_gap_pct) begin
        rvalid <= 1'b1;
        rdata  <= mem_beat(read_q[0].addr + 16 * r_beat);
        rresp  <= read_q[0].err ? AxiRespSlvErr : AxiRespOkay;
        rlast  <= (r_beat == read_q[0].len);
      end else begin
        rvalid <= 1'b0;
        rlast  <= 1'b0;
      end
    end
  end

  // Write side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      b_q.delete();
      w_beat = 0;
      writes_out = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        burst.addr  = awaddr;
        burst.len   = awlen;
        burst.ready = 0;
        burst.err   = ($urandom % 100) < err_pct;
        if (awsize != 3'd4 || awburst != AxiBurstIncr || awlen > 15 ||
            (awaddr[11:4] + awlen) > 255 || awaddr[3:0] != 0) begin
          fail($sformatf("bad AW addr %h len %0d", awaddr, awlen));
        end
        aw_q.push_back(burst);
        writes_out++;
      end
      if (wvalid && wready) begin
        if (aw_q.size() == 0) begin
          fail("W beat before its address");
        end else begin
          /* verilator unroll_disable */
          for (int i = 0; i < AxiStrbW; i++) begin
            if (wstrb[i]) written[aw_q[0].addr+16*w_beat+i] = wdata[i*8+:8];
          end
          if (wlast != (w_beat == aw_q[0].len)) fail("WLAST in the wrong beat");
          if (wlast) begin
            burst_t burst;
            burst = aw_q.pop_front();
            burst.ready = cycle + (b_delay_max == 0 ? 0 : $urandom % b_delay_max);
            b_q.push_back(burst);
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      if (bvalid && bready) begin
        burst_t burst;
        burst = b_q.pop_front();
        if (bresp != AxiRespOkay) model_wr_err++;
        writes_out--;
      end
      awready <= ($urandom % 100) >= w_stall_pct;
      wready  <= (aw_q.size() != 0) && (($urandom % 100) >= w_stall_pct);
      if (bvalid && !bready) begin
        bvalid <= 1'b1;
      end else if (b_q.size() != 0 && cycle >= b_q[0].ready) begin
        bvalid <= 1'b1;
        bresp  <= b_q[0].err ? AxiRespSlvErr : AxiRespOkay;
      end else begin
        bvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_err) dut_rd_err++;
      if (wr_err) dut_wr_err++;
    end
  end

  // No port offers or accepts anything in reset
  always @(posedge clk) begin
    if (!rst_n && (arvalid || awvalid || wvalid || rready || bready || (|wc_req_ready) ||
                   (|wc_beat_ready))) begin
      fail("a port is open during reset");
    end
  end

  // Soft reset: nothing new until every owed beat and response is back
  bit          drain_check = 1'b0;
  int unsigned ar_allowed = 0;
  int unsigned aw_allowed = 0;

  always @(posedge clk) begin
    if (rst_n && drain_check) begin
      if (reads_out == 0 && writes_out == 0 && read_q.size() == 0 && aw_q.size() == 0 &&
          b_q.size() == 0 && !(arvalid && ar_allowed == 0) && !(awvalid && aw_allowed == 0)) begin
        drain_check = 1'b0;
      end else begin
        if (arvalid && arready) begin
          if (ar_allowed == 0) fail("new read issued while draining");
          else ar_allowed--;
        end
        if (awvalid && awready) begin
          if (aw_allowed == 0) fail("new write issued while draining");
          else aw_allowed--;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Picture model. Loops in the model are kept rolled, which keeps the build of
  // this testbench short.

  function automatic int unsigned sample (
      input logic [AxiAddrW-1:0] base, input int unsigned stride, input int x, input int y,
      input int w, input int h, input int unit, input int offset);
    longint unsigned addr;
    if (x < 0) x = 0;
    if (x > w - 1) x = w - 1;
    if (y < 0) y = 0;
    if (y > h - 1) y = h - 1;
    if (cfg.fmt == FmtNv12) begin
      addr = base + longint'(y) * stride + longint'(x) * unit + offset;
      return mem_byte(addr);
    end
    addr = base + longint'(y) * stride + longint'(x) * unit * 2 + offset * 2;
    return ({mem_byte(addr + 1), mem_byte(addr)} >> 6);
  endfunction

  function automatic int unsigned ref_luma(input int x, input int y);
    return sample (cfg.ref_y_base, cfg.rec_stride, x, y, cfg.width, cfg.height, 1, 0);
  endfunction

  function automatic int unsigned ref_chroma(input int comp, input int x, input int y);
    return sample (cfg.ref_c_base, cfg.rec_stride, x, y, cfg.width / 2, cfg.height / 2, 2, comp);
  endfunction

  function automatic int unsigned src_luma(input int x, input int y);
    return sample (cfg.src_y_base, cfg.src_stride, x, y, cfg.width, cfg.height, 1, 0);
  endfunction

  function automatic int unsigned src_chroma(input int comp, input int x, input int y);
    return sample (cfg.src_c_base, cfg.src_stride, x, y, cfg.width / 2, cfg.height / 2, 2, comp);
  endfunction

  // IME vectors seen in this frame, integer samples, by CTU
  int line_x[int];
  int line_y[int];
  ctu_info_t expect_info[int];

  function automatic int clampi(input int v, input int lo, input int hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  function automatic int median3(input int a, input int b, input int c);
    int lo;
    int hi;
    lo = a < b ? a : b;
    hi = a < b ? b : a;
    return clampi(c, lo, hi);
  endfunction

  function automatic ctu_info_t model_info(input int cx, input int cy);
    ctu_info_t info;
    int cols;
    int xs[$];
    int ys[$];
    int px;
    int py;
    int wx;
    int wy;
    cols = cfg.ctu_cols;
    info = '0;

    // Predictor
    if (!cfg.idr && cy > 0) begin
      /* verilator unroll_disable */
      for (int k = -1; k <= 1; k++) begin
        int key;
        bit ok;
        key = (cy - 1) * 64 + cx + k;
        ok  = (cx + k >= 0) && (cx + k < cols) && line_x.exists(key);
        if (k == 0) ok = ok && cols >= 2;
        if (k == 1) ok = ok && cols >= 3;
        if (ok) begin
          xs.push_back(line_x[key]);
          ys.push_back(line_y[key]);
        end
      end
    end
    px = 0;
    py = 0;
    if (xs.size() == 3) begin
      px = median3(xs[0], xs[1], xs[2]);
      py = median3(ys[0], ys[1], ys[2]);
    end else if (xs.size() == 2) begin
      px = (xs[0] + xs[1]) / 2;
      py = (ys[0] + ys[1]) / 2;
    end else if (xs.size() == 1) begin
      px = xs[0];
      py = ys[0];
    end
    px = clampi(px, -28 - 32 * cx, int'(cfg.width) - 4 - 32 * cx);
    py = clampi(py, -44 - 32 * cy, int'(cfg.height) + 12 - 32 * cy);

    // Refresh areas, with the second clamp of the refreshed area
    if (cfg.slice_type == SliceP && cfg.refresh_width != 0) begin
      int band_end;
      band_end = int'(cfg.refresh_col) + int'(cfg.refresh_width);
      if (cx < int'(cfg.refresh_col)) begin
        int limit;
        limit = 32 * int'(cfg.refresh_col) - 8;
        info.refresh_limited = 1'b1;
        info.refresh_limit_x = 13'(limit);
        if (px > limit - 68 - 32 * cx) px = limit - 68 - 32 * cx;
        if (px < -28 - 32 * cx) px = -28 - 32 * cx;
      end
      info.in_refresh_band = (cx >= int'(cfg.refresh_col)) && (cx < band_end);
      info.refresh_edge = (cx == band_end - 1) && (cx + 1 < cols) && (cy > 0);
    end
    wx = 32 * cx + px - 36;
    wy = 32 * cy + py - 20;
    info.win_x = 13'(wx);
    info.win_y = 13'(wy);
    info.pmv.x = 16'(4 * px);
    info.pmv.y = 16'(4 * py);

    // Co-located motion
    /* verilator unroll_disable */
    for (int k = 0; k < 6; k++) begin
      int bx;
      int by;
      longint unsigned addr;
      bx   = 2 * cx + (k >= 4 ? 2 : k % 2);
      by   = 2 * cy + (k >= 4 ? k - 4 : k / 2);
      addr = cfg.mv_rd_base + longint'(by) * cfg.mv_stride + longint'(bx) * 8;
      if (cfg.tmvp_en && !cfg.idr && 16 * bx < cfg.width && 16 * by < cfg.height && mem_byte(
              addr + 4
          ) [0]) begin
        info.col[k].avail = 1'b1;
        info.col[k].mv.x  = {mem_byte(addr + 1), mem_byte(addr)};
        info.col[k].mv.y  = {mem_byte(addr + 3), mem_byte(addr + 2)};
      end
    end

    // ROI
    if (cfg.roi_en) begin
      int roi;
      roi = $signed(mem_byte(cfg.roi_base + longint'(cy) * cfg.roi_stride + cx));
      info.roi_offset = 8'(clampi(roi, -51, 51));
    end
    return info;
  endfunction

  // ---------------------------------------------------------------------------
  // Port checkers: every request pushes its expectation, data must follow in
  // exactly two cycles

  typedef struct {
    longint unsigned due;
    logic [4*24*PixW-1:0] data;
    string what;
    bit any_data;
  } expect_t;

  expect_t ringa_expect[$];
  expect_t ringb_expect[$];
  expect_t md_expect[$];
  expect_t fme_expect[$];
  expect_t lf_expect[$];

  task automatic check_port(ref expect_t queue[$], input logic valid,
                            input logic [4*24*PixW-1:0] data, input string port);
    if (valid) begin
      if (queue.size() == 0) begin
        fail($sformatf("%s: data with no request", port));
      end else begin
        expect_t e;
        e = queue.pop_front();
        if (e.due != cycle) fail($sformatf("%s: data at %0d, due %0d", port, cycle, e.due));
        if (!e.any_data && e.data !== data) begin
          int first;
          first = -1;
          /* verilator unroll_disable */
          for (int i = 0; i < 96; i++) begin
            if (first < 0 && e.data[i*PixW+:PixW] !== data[i*PixW+:PixW]) first = i;
          end
          fail($sformatf(
               "%s: %s mismatch from sample %0d (%0d, expected %0d)",
               port,
               e.what,
               first,
               data[first*PixW+:PixW],
               e.data[first*PixW+:PixW]
               ));
        end
      end
    end else if (queue.size() != 0 && queue[0].due < cycle) begin
      fail($sformatf("%s: %s missing", port, queue[0].what));
      void'(queue.pop_front());
    end
  endtask

  // A soft reset drops every read in flight
  always @(posedge clk) begin
    if (clear) begin
      ringa_expect.delete();
      ringb_expect.delete();
      md_expect.delete();
      fme_expect.delete();
      lf_expect.delete();
      bc_expect.delete();
    end
  end

  always @(negedge clk) begin
    if (rst_n && !clear) begin
      check_port(ringa_expect, ringa_data_valid, (4 * 24 * PixW)'(ringa_data), "ring A");
      check_port(ringb_expect, ringb_data_valid, ringb_data, "ring B");
      check_port(md_expect, md_data_valid, (4 * 24 * PixW)'(md_data), "md source");
      check_port(fme_expect, fme_data_valid, (4 * 24 * PixW)'(fme_data), "fme source");
      check_port(lf_expect, lf_data_valid, (4 * 24 * PixW)'(lf_data), "lf source");
    end
  end

  function automatic logic [4*24*PixW-1:0] ringa_model(input ctu_info_t info, input int x,
                                                       input int y);
    ringa_seg_t seg;
    /* verilator unroll_disable */
    for (int i = 0; i < ImeSegWidth; i++) begin
      seg[i] = PixW'(ref_luma(int'(info.win_x) + x + i, int'(info.win_y) + y));
    end
    return (4 * 24 * PixW)'(seg);
  endfunction

  function automatic logic [4*24*PixW-1:0] ringb_model(input ctu_info_t info, input comp_e comp,
                                                       input int x, input int y);
    ringb_seg_t seg;
    /* verilator unroll_disable */
    for (int j = 0; j < RingBRows; j++) begin
      /* verilator unroll_disable */
      for (int i = 0; i < RingBSegWidth; i++) begin
        if (comp == CompY) begin
          seg[j][i] = PixW'(ref_luma(int'(info.win_x) + x + i, int'(info.win_y) + y + j));
        end else begin
          seg[j][i] = PixW'(ref_chroma(comp == CompCr, (int'(info.win_x) >>> 1) + x + i,
                                       (int'(info.win_y) >>> 1) + y + j));
        end
      end
    end
    return seg;
  endfunction

  function automatic logic [4*24*PixW-1:0] src_model(input ctu_token_t token, input comp_e comp,
                                                     input int row);
    pix_row_t value;
    value = '0;
    /* verilator unroll_disable */
    for (int i = 0; i < CtuSize; i++) begin
      if (comp == CompY) begin
        value[i] = PixW'(src_luma(32 * token.ctu_x + i, 32 * token.ctu_y + row));
      end else if (i < CtuSize / 2) begin
        value[i] = PixW'(src_chroma(comp == CompCr, 16 * token.ctu_x + i, 16 * token.ctu_y + row));
      end
    end
    return (4 * 24 * PixW)'(value);
  endfunction

  // Broadcast of the S1 CTU
  src_row_t bc_expect[$];

  function automatic void push_broadcast(input ctu_token_t token);
    src_row_t record;
    int x0;
    int y0;
    x0 = 32 * token.ctu_x;
    y0 = 32 * token.ctu_y;
    record = '0;
    record.kind = SrcRowAbove;
    /* verilator unroll_disable */
    for (int i = 0; i < SrcAboveLen; i++) begin
      record.pix[i]   = PixW'(src_luma(x0 - 1 + i, y0 - 1));
      record.avail[i] = (y0 > 0) && (x0 - 1 + i >= 0) && (x0 - 1 + i < cfg.width);
    end
    bc_expect.push_back(record);
    /* verilator unroll_disable */
    for (int r = 0; r < 32; r++) begin
      record = '0;
      record.kind = SrcRowY;
      record.row = 5'(r);
      /* verilator unroll_disable */
      for (int i = 0; i < CtuSize; i++) begin
        record.pix[i]   = PixW'(src_luma(x0 + i, y0 + r));
        record.avail[i] = (y0 + r < cfg.height) && (x0 + i < cfg.width);
      end
      bc_expect.push_back(record);
    end
    /* verilator unroll_disable */
    for (int c = 0; c < 2; c++) begin
      /* verilator unroll_disable */
      for (int r = 0; r < 16; r++) begin
        record = '0;
        record.kind = c == 0 ? SrcRowCb : SrcRowCr;
        record.row = 5'(r);
        /* verilator unroll_disable */
        for (int i = 0; i < CtuSize / 2; i++) begin
          record.pix[i]   = PixW'(src_chroma(c, x0 / 2 + i, y0 / 2 + r));
          record.avail[i] = (y0 / 2 + r < cfg.height / 2) && (x0 / 2 + i < cfg.width / 2);
        end
        bc_expect.push_back(record);
      end
    end
  endfunction

  longint unsigned bc_start = 0;
  int unsigned     bc_count = 0;

  always @(negedge clk) begin
    if (rst_n && src_s1_valid && !clear) begin
      if (bc_expect.size() == 0) begin
        fail("broadcast record with no CTU in S1");
      end else begin
        src_row_t e;
        e = bc_expect.pop_front();
        if (bc_count == 0 && cycle > bc_start + 4) fail("broadcast started late");
        if (e !== src_s1) begin
          fail($sformatf("broadcast record %0d (kind %0d row %0d) mismatch", bc_count, e.kind, e.row
               ));
        end
        bc_count++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write clients, each in its own region

  byte unsigned expect_mem           [longint unsigned];
  int unsigned  resp_pending         [3] = '{0, 0, 0};
  int unsigned  resp_seen            [3] = '{0, 0, 0};
  int unsigned  resp_checked = 0;
  bit           clients_on = 1'b0;
  bit           clients_abort = 1'b0;
  int unsigned  bursts_written = 0;
  bit           kick                 [3] = '{0, 0, 0};

  function automatic int client_of(input longint unsigned addr);
    return int'((addr - WriteRegion) / ClientSpan);
  endfunction

  task automatic client_run(input int id);
    forever begin
      @(negedge clk);
      if (clients_on && !clients_abort && rst_n && (kick[id] || ($urandom % 8 == 0))) begin
        longint unsigned addr;
        int len;
        kick[id] = 1'b0;
        addr = WriteRegion + id * ClientSpan + 16 * ($urandom % 4000);
        len = $urandom % 16;
        if (addr[11:4] + len > 255) len = 255 - addr[11:4];
        wc_req_valid[id] = 1'b1;
        wc_req[id].addr  = addr;
        wc_req[id].len   = 4'(len);
        do @(posedge clk); while (!(wc_req_ready[id] && wc_req_valid[id]) && !clients_abort);
        @(negedge clk);
        wc_req_valid[id] = 1'b0;
        if (clients_abort) continue;
        resp_pending[id]++;
        bursts_written++;
        /* verilator unroll_disable */
        for (int b = 0; b <= len && !clients_abort; b++) begin
          mem_wr_beat_t beat;
          while (($urandom % 100) < 25) @(negedge clk);
          beat.data = {$urandom, $urandom, $urandom, $urandom};
          beat.strb = 16'($urandom);
          beat.last = (b == len);
          wc_beat[id] = beat;
          wc_beat_valid[id] = 1'b1;
          do @(posedge clk); while (!(wc_beat_ready[id] && wc_beat_valid[id]) && !clients_abort);
          if (wc_beat_ready[id] && wc_beat_valid[id]) begin
            /* verilator unroll_disable */
            for (int i = 0; i < AxiStrbW; i++) begin
              if (beat.strb[i]) expect_mem[addr+16*b+i] = beat.data[i*8+:8];
            end
          end
          @(negedge clk);
          wc_beat_valid[id] = 1'b0;
        end
      end
    end
  endtask

  // Responses come back in order per client, for the burst the memory answers
  always @(negedge clk) begin
    if (rst_n && !clear) begin
      /* verilator unroll_disable */
      for (int c = 0; c < 3; c++) begin
        if (wc_resp_valid[c]) begin
          if (!(bvalid && bready) || b_q.size() == 0) begin
            fail($sformatf("client %0d: response with no write response on the bus", c));
          end else begin
            if (client_of(b_q[0].addr) != c)
              fail($sformatf("client %0d: response of another client", c));
            if (wc_resp_err[c] != (bresp != AxiRespOkay)) fail("write response error flag differs");
            resp_seen[c]++;
            resp_checked++;
          end
        end
      end
    end
  end

  task automatic check_written();
    int unsigned bad;
    bad = 0;
    foreach (expect_mem[a]) begin
      if (mem_byte(a) != expect_mem[a]) bad++;
    end
    foreach (written[a]) begin
      if (a >= WriteRegion && !expect_mem.exists(a)) bad++;
    end
    if (bad != 0) fail($sformatf("%0d written bytes differ from the client data", bad));
  endtask

  // ---------------------------------------------------------------------------
  // Pipeline emulation

  typedef struct {
    int cx;
    int cy;
  } pos_t;

  pos_t            work                 [$];
  int unsigned     src_bank = 0;
  int unsigned     sres_bank = 0;
  int unsigned     bubble_pct = 0;
  int unsigned     reader_pct = 50;
  bit              reader_sweep = 1'b0;
  int unsigned     zero_mv_pct = 50;
  bit              abort = 1'b0;
  bit              early_release = 1'b0;
  bit              s0_busy = 1'b0;
  longint unsigned s0_start = 0;
  int unsigned     s0_max = 0;
  longint unsigned s0_sum = 0;
  int unsigned     s0_count = 0;
  int unsigned     frame_ctus = 0;

  task automatic pulse_frame_start();
    @(negedge clk);
    frame_start = 1'b1;
    @(negedge clk);
    frame_start = 1'b0;
    line_x.delete();
    line_y.delete();
  endtask

  task automatic reader_s1(input ctu_token_t token);
    ctu_info_t info;
    int reads;
    int limit;
    info  = expect_info[token.ctu_idx];
    reads = 0;
    limit = !early_release ? 80 : ($urandom % 4 == 0) ? 3 + $urandom % 6 : 2 + $urandom % 120;
    while (!abort && ((s0_busy && !early_release) || reads < limit)) begin
      @(negedge clk);
      reads++;
      if (abort) break;
      ringa_rd_valid = 1'b0;
      if (($urandom % 100) < reader_pct) begin
        expect_t e;
        int x;
        int y;
        // A sweeping reader steps down the rows of one column like the
        // integer search, which keeps the same slot banks busy for long
        if (reader_sweep) begin
          x = (reads / 72) % 72;
          y = reads % 72;
        end else begin
          x = $urandom % 72;
          y = $urandom % 72;
        end
        ringa_rd_valid = 1'b1;
        ringa_rd.x = 7'(x);
        ringa_rd.y = 7'(y);
        e.due = cycle + 2;
        e.data = ringa_model(info, x, y);
        e.what = $sformatf("ctu %0d window (%0d,%0d)", token.ctu_idx, x, y);
        // IDR windows are not fetched, so their samples are undefined
        e.any_data = cfg.idr;
        ringa_expect.push_back(e);
      end
    end
    @(negedge clk);
    ringa_rd_valid = 1'b0;

    // Early release, possibly while S0 is allocating or filling
    if (early_release && !abort) begin
      ringa_release = 1'b1;
      @(negedge clk);
      ringa_release = 1'b0;
    end
  endtask

  task automatic reader_s2(input ctu_token_t token);
    ctu_info_t info;
    int reads;
    int limit;
    info  = expect_info[token.ctu_idx];
    reads = 0;
    limit = !early_release ? 80 : ($urandom % 4 == 0) ? 3 + $urandom % 6 : 2 + $urandom % 120;
    while (!abort && ((s0_busy && !early_release) || reads < limit)) begin
      @(negedge clk);
      reads++;
      if (abort) break;
      ringb_rd_valid = 1'b0;
      md_rd_valid = 1'b0;
      fme_rd_valid = 1'b0;
      if (($urandom % 100) < reader_pct) begin
        expect_t e;
        comp_e comp;
        int x;
        int y;
        comp = comp_e'($urandom % 3);
        x = comp == CompY ? $urandom % 81 : $urandom % 29;
        y = comp == CompY ? $urandom % 69 : $urandom % 33;
        ringb_rd_valid = 1'b1;
        ringb_rd.comp = comp;
        ringb_rd.x = 7'(x);
        ringb_rd.y = 7'(y);
        e.due = cycle + 2;
        e.data = ringb_model(info, comp, x, y);
        e.what = $sformatf("ctu %0d comp %0d (%0d,%0d)", token.ctu_idx, comp, x, y);
        e.any_data = cfg.idr;
        ringb_expect.push_back(e);
      end
      /* verilator unroll_disable */
      for (int port = 0; port < 2; port++) begin
        if (($urandom % 100) < 30) begin
          expect_t e;
          src_rd_t request;
          request.bank = token.src_bank;
          request.comp = comp_e'($urandom % 3);
          request.row = 5'(request.comp == CompY ? $urandom % 32 : $urandom % 16);
          e.due = cycle + 2;
          e.data = src_model(token, request.comp, request.row);
          e.what = $sformatf("ctu %0d comp %0d row %0d", token.ctu_idx, request.comp, request.row);
          if (port == 0) begin
            md_rd_valid = 1'b1;
            md_rd = request;
            md_expect.push_back(e);
          end else begin
            fme_rd_valid = 1'b1;
            fme_rd = request;
            fme_expect.push_back(e);
          end
        end
      end
    end
    @(negedge clk);
    ringb_rd_valid = 1'b0;
    md_rd_valid = 1'b0;
    fme_rd_valid = 1'b0;
    if (early_release && !abort) begin
      ringb_release = 1'b1;
      @(negedge clk);
      ringb_release = 1'b0;
    end
  endtask

  task automatic reader_s3(input ctu_token_t token);
    int reads;
    reads = 0;
    while (!abort && (s0_busy || reads < 80)) begin
      @(negedge clk);
      reads++;
      if (abort) break;
      lf_rd_valid = 1'b0;
      if (($urandom % 100) < 30) begin
        expect_t e;
        lf_rd.bank = token.src_bank;
        lf_rd.comp = comp_e'($urandom % 3);
        lf_rd.row = 5'(lf_rd.comp == CompY ? $urandom % 32 : $urandom % 16);
        e.due = cycle + 2;
        e.data = src_model(token, lf_rd.comp, lf_rd.row);
        e.what = $sformatf("ctu %0d comp %0d row %0d", token.ctu_idx, lf_rd.comp, lf_rd.row);
        lf_rd_valid = 1'b1;
        lf_expect.push_back(e);
      end
    end
    @(negedge clk);
    lf_rd_valid = 1'b0;
  endtask

  int unsigned ime_skip_pct = 0;

  task automatic ime_s1(input ctu_token_t token);
    int wait_cycles;
    int mx;
    int my;
    wait_cycles = 5 + $urandom % 200;
    repeat (wait_cycles) @(negedge clk);
    if (abort) return;

    // Outside the contract: a vector that never arrives leaves its CTU unusable
    if (($urandom % 100) < ime_skip_pct) return;
    if (($urandom % 100) < zero_mv_pct) begin
      mx = 0;
      my = 0;
    end else begin
      mx = int'($urandom % 97) - 48;
      my = int'($urandom % 49) - 24;
    end
    ime_valid = 1'b1;
    ime_mv.x = 16'(4 * mx);
    ime_mv.y = 16'(4 * my);
    line_x[token.ctu_y*64+token.ctu_x] = mx;
    line_y[token.ctu_y*64+token.ctu_x] = my;
    @(negedge clk);
    ime_valid = 1'b0;
  endtask

  // Internal events the stimulus must reach: window reuse and 4 KB splits
  int unsigned reuse_count = 0;
  int unsigned row_down_count = 0;
  int unsigned row_up_count = 0;
  int unsigned split_count = 0;
  int unsigned release_at_alloc = 0;
  bit          ctu_reused = 1'b0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_seq.alloc_valid_o) begin
      ctu_reused = u_dut.u_seq.alloc_reuse_o;
      if (u_dut.u_seq.alloc_reuse_o) reuse_count++;
      if (u_dut.u_seq.alloc_reuse_o && u_dut.u_seq.alloc_move_o > 0) row_down_count++;
      if (u_dut.u_seq.alloc_reuse_o && u_dut.u_seq.alloc_move_o < 0) row_up_count++;
    end
    if (rst_n && u_dut.u_seq.alloc_valid_o && (ringa_release || ringb_release)) begin
      release_at_alloc++;
    end
    if (rst_n && u_dut.u_seq.rd_req_valid_o && u_dut.u_seq.rd_req_ready_i &&
        !u_dut.u_seq.split_last) begin
      split_count++;
    end
  end

  task automatic wait_s0(input ctu_token_t token);
    longint unsigned start;
    start = cycle;
    ctu_reused = 1'b0;
    while (!abort) begin
      @(posedge clk);
      if (done) break;
      if (cycle - start > 20000) begin
        fail($sformatf("S0 of ctu %0d never finished", token.ctu_idx));
        break;
      end
    end
    // Only full window reloads count for the budget
    if (!abort && !ctu_reused) begin
      int unsigned spent;
      spent = int'(cycle - start);
      s0_sum += spent;
      s0_count++;
      if (spent > s0_max) s0_max = spent;
    end
    s0_busy = 1'b0;
  endtask

  // One slot: shift the tokens, run every stage's activity, release the rings
  task automatic run_slot(input bit new_ctu, input pos_t pos);
    token_vec_t next;
    next = tokens << $bits(ctu_token_t);
    next[0] = '0;
    if (new_ctu) begin
      next[0].valid = 1'b1;
      next[0].ctu_x = CtuColW'(pos.cx);
      next[0].ctu_y = CtuRowW'(pos.cy);
      next[0].ctu_idx = CtuIdxW'(pos.cy * cfg.ctu_cols + pos.cx);
      next[0].frame_first = (frame_ctus == 0);
      next[0].row_first = (pos.cx == 0);
      next[0].src_bank = 2'(src_bank);
      next[0].sres_bank = 2'(sres_bank);
      src_bank = (src_bank + 1) % 4;
      sres_bank = (sres_bank + 1) % 3;
      frame_ctus++;
      expect_info[pos.cy*cfg.ctu_cols+pos.cx] = model_info(pos.cx, pos.cy);
    end

    @(negedge clk);
    tokens = next;
    slot_start = 1'b1;
    s0_busy = next[0].valid;
    bc_start = cycle;
    bc_count = 0;
    if (next[1].valid) push_broadcast(next[1]);
    @(negedge clk);
    slot_start = 1'b0;

    // CTU facts are constant for the slot
    if (next[1].valid && info_s1 !== expect_info[next[1].ctu_idx]) begin
      fail($sformatf("info_s1 of ctu %0d differs", next[1].ctu_idx));
    end
    if (next[2].valid && info_s2 !== expect_info[next[2].ctu_idx]) begin
      fail($sformatf("info_s2 of ctu %0d differs", next[2].ctu_idx));
    end

    fork
      if (next[0].valid) wait_s0(next[0]);
      if (next[1].valid) reader_s1(next[1]);
      if (next[1].valid) ime_s1(next[1]);
      if (next[2].valid) reader_s2(next[2]);
      if (next[3].valid) reader_s3(next[3]);
      repeat (80) @(negedge clk);
    join
    if (abort) return;

    repeat (3) @(negedge clk);
    if (bc_expect.size() != 0) begin
      fail($sformatf("%0d broadcast records missing", bc_expect.size()));
      bc_expect.delete();
    end
    if (!early_release) begin
      ringa_release = next[1].valid;
      ringb_release = next[2].valid;
      @(negedge clk);
      ringa_release = 1'b0;
      ringb_release = 1'b0;
    end
  endtask

  task automatic run_frame(input int row_first, input int row_last);
    frame_ctus = 0;
    pulse_frame_start();
    /* verilator unroll_disable */
    for (int r = row_first; r <= row_last; r++) begin
      /* verilator unroll_disable */
      for (int c = 0; c < cfg.ctu_cols; c++) begin
        work.push_back('{cx: c, cy: r});
      end
    end
    while (work.size() != 0 && !abort) begin
      if (($urandom % 100) < bubble_pct) begin
        run_slot(1'b0, '{cx: 0, cy: 0});
      end else begin
        run_slot(1'b1, work.pop_front());
      end
    end
    /* verilator unroll_disable */
    for (int k = 0; k < 4 && !abort; k++) run_slot(1'b0, '{cx: 0, cy: 0});
    work.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Configurations

  task automatic set_picture(input int width, input int height, input src_fmt_e fmt, input bit idr,
                             input int pic_seed);
    int bytes;
    cfg = '0;
    cfg.width = PicDimW'(width);
    cfg.height = PicDimW'(height);
    cfg.ctu_cols = CtuColW'((width + 31) / 32);
    cfg.ctu_rows = CtuRowW'((height + 31) / 32);
    cfg.fmt = fmt;
    cfg.bit_depth = fmt == FmtNv12 ? 4'd8 : 4'd10;
    cfg.idr = idr;
    cfg.slice_type = idr ? SliceI : SliceP;
    cfg.tmvp_en = 1'b1;
    cfg.roi_en = 1'b1;
    bytes = fmt == FmtNv12 ? 1 : 2;
    // Strides that are not powers of two, so rows cross 4 KB pages
    cfg.src_stride = 16'((width * bytes + 16 + 15) / 16 * 16 + 48);
    cfg.rec_stride = 16'((width * bytes + 15) / 16 * 16 + 80);
    cfg.src_y_base = 40'h00_0030;
    cfg.src_c_base = cfg.src_y_base + 40'(cfg.src_stride) * 40'(height) + 40'h1F0;
    cfg.ref_y_base = 40'h20_0000 + 40'h0050;
    cfg.ref_c_base = cfg.ref_y_base + 40'(cfg.rec_stride) * 40'(height) + 40'h110;
    cfg.mv_rd_base = 40'h50_0040;
    cfg.mv_stride = 16'(((width + 15) / 16 * 8 + 15) / 16 * 16 + 32);
    cfg.roi_base = 40'h60_0010;
    cfg.roi_stride = 16'h0050;
    picture_seed = pic_seed;
  endtask

  // Client activity ends, then every burst must be answered and written
  task automatic settle_writes();
    clients_on = 1'b0;
    repeat (50) @(negedge clk);
    while (!wr_idle) @(negedge clk);
    repeat (5) @(negedge clk);
    /* verilator unroll_disable */
    for (int c = 0; c < 3; c++) begin
      if (resp_seen[c] != resp_pending[c]) begin
        fail($sformatf("client %0d: %0d responses for %0d writes", c, resp_seen[c], resp_pending[c]
             ));
      end
    end
    check_written();
  endtask

  task automatic report_s0(input string name);
    $display("S0 %s: %0d CTUs with a full reload, mean %0d cycles, max %0d cycles (budget %0d)",
             name, s0_count, s0_count == 0 ? 0 : int'(s0_sum / s0_count), s0_max, Budget);
  endtask

  task automatic reset_s0_stats();
    s0_max   = 0;
    s0_sum   = 0;
    s0_count = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  initial begin
    int unsigned s;
    if ($value$plusargs("seed=%d", s)) seed = s;
    void'($urandom(seed));
    cfg = '0;
    fork
      client_run(0);
      client_run(1);
      client_run(2);
    join_none

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Budget: interior CTUs, full window reloads, fixed 150-cycle latency
    lat_fixed = 1'b1;
    lat_max = 150;
    zero_mv_pct = 0;
    for (int load = 0; load <= 100; load += 50) begin
      reader_pct = load;
      set_picture(320, 192, FmtP010, 1'b0, 11);
      reset_s0_stats();
      run_frame(1, 3);
      report_s0($sformatf("P010 full reload at 150-cycle latency, readers %0d%%", load));
    end
    reader_pct = 100;
    reader_sweep = 1'b1;
    set_picture(320, 192, FmtP010, 1'b0, 13);
    reset_s0_stats();
    run_frame(1, 3);
    report_s0("P010 full reload at 150-cycle latency, ring A reader sweeping rows");
    reader_sweep = 1'b0;
    if (s0_max > Budget) fail("P010 S0 budget missed");
    set_picture(320, 192, FmtNv12, 1'b0, 12);
    reset_s0_stats();
    run_frame(1, 3);
    report_s0("NV12 full reload at 150-cycle latency");
    if (s0_max > Budget) fail("NV12 S0 budget missed");

    // Picture edges: last partial row of 1080 lines, width not a multiple of 32
    lat_fixed = 1'b0;
    r_gap_pct = 20;
    ar_stall_pct = 20;
    w_stall_pct = 20;
    b_delay_max = 40;
    err_pct = 2;
    bubble_pct = 15;
    reader_pct = 60;
    zero_mv_pct = 50;
    clients_on = 1'b1;
    early_release = 1'b1;
    set_picture(200, 1080, FmtP010, 1'b0, 21);
    run_frame(31, 33);
    set_picture(200, 1080, FmtNv12, 1'b0, 22);
    cfg.roi_en = 1'b0;
    run_frame(32, 33);
    set_picture(200, 1080, FmtNv12, 1'b1, 23);
    run_frame(33, 33);

    // Refresh band: CTU column 0 refreshed (its limit beats the window clamp),
    // a band in the middle, and a band cut by the right picture edge
    zero_mv_pct = 10;
    set_picture(200, 96, FmtNv12, 1'b0, 27);
    cfg.refresh_width = 1;
    cfg.refresh_col = 1;
    run_frame(0, 2);
    set_picture(200, 96, FmtP010, 1'b0, 28);
    cfg.refresh_width = 2;
    cfg.refresh_col = 4;
    run_frame(0, 2);
    set_picture(200, 96, FmtNv12, 1'b0, 29);
    cfg.refresh_width = 3;
    cfg.refresh_col = 5;
    run_frame(0, 2);
    zero_mv_pct = 50;

    // Pictures of one and two CTU columns, and vectors that go missing
    set_picture(24, 40, FmtNv12, 1'b0, 24);
    run_frame(0, 1);
    set_picture(56, 72, FmtP010, 1'b0, 25);
    run_frame(0, 2);
    ime_skip_pct = 30;
    set_picture(104, 128, FmtP010, 1'b0, 26);
    run_frame(0, 3);
    ime_skip_pct = 0;
    settle_writes();
    $display("edge frames done: %0d bursts read, %0d written, %0d read errors, %0d write errors",
             bursts_read, bursts_written, model_rd_err, model_wr_err);

    // Soft reset in the middle of S0 with write bursts in flight
    clients_on = 1'b1;
    set_picture(136, 96, FmtP010, 1'b0, 31);
    fork
      run_frame(0, 2);
      begin
        repeat (2500 + $urandom % 800) @(negedge clk);
        while (!(awvalid || wvalid) || reads_out == 0) @(negedge clk);
        // An address already on the bus may still be accepted in the clear cycle
        ar_allowed = arvalid ? 1 : 0;
        aw_allowed = awvalid ? 1 : 0;
        drain_check = 1'b1;
        clear = 1'b1;
        clients_abort = 1'b1;
        abort = 1'b1;
        $display("soft reset at cycle %0d with %0d reads and %0d writes outstanding", cycle,
                 reads_out, writes_out);
        @(negedge clk);
        clear = 1'b0;
      end
    join
    wc_req_valid = '0;
    wc_beat_valid = '0;
    ringa_rd_valid = 1'b0;
    ringb_rd_valid = 1'b0;
    md_rd_valid = 1'b0;
    fme_rd_valid = 1'b0;
    lf_rd_valid = 1'b0;
    tokens = '0;
    ringa_expect.delete();
    ringb_expect.delete();
    md_expect.delete();
    fme_expect.delete();
    lf_expect.delete();
    bc_expect.delete();
    s0_busy = 1'b0;
    abort = 1'b0;
    clients_abort = 1'b0;
    resp_pending = '{0, 0, 0};
    resp_seen = '{0, 0, 0};
    src_bank = 0;
    sres_bank = 0;

    // The next frame starts at once; its reads must wait for the drain
    set_picture(136, 96, FmtP010, 1'b1, 32);
    run_frame(0, 2);
    if (drain_check) fail("drain never finished");
    clients_on = 1'b1;
    set_picture(136, 96, FmtNv12, 1'b0, 33);
    run_frame(0, 2);
    settle_writes();

    // Hard reset in mid-traffic, memory model reset with it
    clients_on = 1'b1;
    set_picture(136, 96, FmtNv12, 1'b0, 41);
    fork
      run_frame(0, 2);
      begin
        repeat (3000 + $urandom % 500) @(negedge clk);
        abort = 1'b1;
        clients_abort = 1'b1;
        rst_n = 1'b0;
        $display("hard reset at cycle %0d", cycle);
      end
    join
    wc_req_valid = '0;
    wc_beat_valid = '0;
    ringa_rd_valid = 1'b0;
    ringb_rd_valid = 1'b0;
    md_rd_valid = 1'b0;
    fme_rd_valid = 1'b0;
    lf_rd_valid = 1'b0;
    tokens = '0;
    ringa_expect.delete();
    ringb_expect.delete();
    md_expect.delete();
    fme_expect.delete();
    lf_expect.delete();
    bc_expect.delete();
    repeat (5) @(negedge clk);
    s0_busy = 1'b0;
    abort = 1'b0;
    clients_abort = 1'b0;
    resp_pending = '{0, 0, 0};
    resp_seen = '{0, 0, 0};
    expect_mem.delete();
    written.delete();
    src_bank = 0;
    sres_bank = 0;

    // A write request in the first cycle after reset
    clients_on = 1'b1;
    kick[0] = 1'b1;
    rst_n = 1'b1;
    set_picture(136, 96, FmtP010, 1'b1, 42);
    run_frame(0, 2);
    settle_writes();

    if (dut_rd_err != model_rd_err) begin
      fail($sformatf("%0d read error pulses for %0d error beats", dut_rd_err, model_rd_err));
    end
    if (dut_wr_err != model_wr_err) begin
      fail($sformatf("%0d write error pulses for %0d error responses", dut_wr_err, model_wr_err));
    end
    $display("reads outstanding peaked at %0d, %0d write responses checked", max_reads_out,
             resp_checked);
    $display("%0d windows reused groups, %0d read jobs were split at a 4 KB page", reuse_count,
             split_count);
    $display("%0d allocations met a release in the same cycle", release_at_alloc);
    if (reuse_count == 0) fail("no window reused groups");
    $display("%0d reused windows moved down and %0d moved up", row_down_count, row_up_count);
    if (row_down_count == 0 || row_up_count == 0) fail("no reused window moved both ways");
    if (split_count == 0) fail("no read crossed a 4 KB page");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  // Overall time limit
  initial begin
    #(2 * 3_000_000);
    $display("TEST FAILED: time limit");
    $finish;
  end

endmodule
