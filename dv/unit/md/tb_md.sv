// Unit testbench of alr_md with alr_mrg, and a random check of alr_mrg alone.
// The engines around S2 are replaced by simple behavioral models with the
// latencies their pages give (the interpolator is a fixed-latency model), so
// the test checks the sequencing, the handshakes, soft reset, the cycles per
// CTU and the structure of every syntax record, not the HEVC values.
`timescale 1ns / 1ps
`include "alr_assert.svh"

module tb_md;
  import alr_pkg::*;
  import alr_mrg_pkg::*;

  localparam int unsigned Width = 80;
  localparam int unsigned Height = 72;
  localparam int unsigned CtuCols = (Width + 31) / 32;
  localparam int unsigned CtuRows = (Height + 31) / 32;
  localparam int unsigned NumCtus = CtuCols * CtuRows;
  localparam int unsigned SlotLimit = 40000;

  logic clk = 1'b0;
  logic clear = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  int unsigned                 seed;
  int unsigned                 errors = 0;
  bit                          worst_case = 0;
  int unsigned                 split_chroma_cbfs = 0;
  // Sparse levels and a distortion that grows with the TU, so split inter CUs win
  bit                          split_favoured = 0;

  // Configuration and tokens
  frame_cfg_t                  cfg;
  logic                        slot_start;
  token_vec_t                  tokens;
  ctu_info_t                   info_s2;
  logic                        done;

  logic                        ime_valid;
  ime_res_t                    ime;
  logic                        intra_valid;
  intra_res_t                  intra;
  logic                        rc_valid;
  rc_res_t                     rc;

  // Port wires of the unit
  logic                        src_rd_valid;
  src_rd_t                     src_rd;
  logic                        src_data_valid;
  pix_row_t                    src_data;
  logic                        ringb_release;
  logic                        fme_cmd_valid;
  logic                        fme_cmd_ready;
  fme_cmd_t                    fme_cmd;
  logic                        fme_pred_valid;
  pred_beat_t                  fme_pred;
  logic                        fme_pred_last;
  logic                        fme_stat_valid;
  fme_stat_t                   fme_stat;
  logic                        fme_refine_valid;
  fme_refine_t                 fme_refine;
  int unsigned                 refine_cmds = 0;
  logic                        ipred_cmd_valid;
  logic                        ipred_cmd_ready;
  ipred_cmd_t                  ipred_cmd;
  logic                        ipred_beat_valid;
  pred_beat_t                  ipred_beat;
  logic                        ipred_beat_last;
  logic                        tqf_cmd_valid;
  logic                        tqf_cmd_ready;
  tq_cmd_t                     tqf_cmd;
  logic                        tqf_in_valid;
  logic                        tqf_in_ready;
  resid_beat_t                 tqf_in;
  logic                        tqf_in_last;
  logic                        tqf_out_valid;
  coef_beat_t                  tqf_out;
  logic                        tqf_out_last;
  logic                        tqf_stat_valid;
  tq_stat_t                    tqf_stat;
  logic                        tqi_cmd_valid;
  logic                        tqi_cmd_ready;
  tq_cmd_t                     tqi_cmd;
  logic                        tqi_in_valid;
  logic                        tqi_in_ready;
  coef_beat_t                  tqi_in;
  logic                        tqi_in_last;
  logic                        tqi_release_valid;
  int unsigned                 releases = 0;
  int unsigned                 inverse_blocks = 0;
  logic                        tqi_out_valid;
  coef_beat_t                  tqi_out;
  logic                        tqi_out_last;
  logic                        syn_rd_valid;
  logic         [         1:0] syn_rd_bank;
  logic         [         3:0] syn_rd_idx;
  cu_syn_t                     syn_rd_cu;
  ctu_syn_t     [SynBanks-1:0] ctu_syn;
  logic                        coef_rd_valid;
  coef_rd_t                    coef_rd;
  coef_sb_t                    coef_rd_data;
  logic                        rec_rd_valid;
  rec_rd_t                     rec_rd;
  pix_row_t                    rec_rd_data;
  dbk_edge_t    [RecBanks-1:0] dbk_edge;
  logic                        mv_req_valid;
  logic                        mv_req_ready;
  mem_wr_req_t                 mv_req;
  logic                        mv_beat_valid;
  logic                        mv_beat_ready;
  mem_wr_beat_t                mv_beat;
  logic                        mv_resp_valid;
  logic                        mv_resp_err;
  logic                        mrg_req_valid;
  mrg_req_t                    mrg_req;
  logic                        mrg_res_valid;
  mrg_res_t                    mrg_res;
  logic                        mrg_skip_start;
  skip_cfg_t                   mrg_skip_cfg;
  logic                        mrg_skip_stat_valid;
  fme_stat_t                   mrg_skip_stat;
  logic                        mrg_skip_done;
  skip_res_t                   mrg_skip_res;

  // Random check of the list builder on its own instance
  logic                        mrg_check_done;
  int unsigned                 mrg_check_errors;

  mrg_check u_mrg_check (
      .clk     (clk),
      .rst_n   (rst_n),
      .done_o  (mrg_check_done),
      .errors_o(mrg_check_errors)
  );

  alr_mrg u_mrg (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clear_i          (clear),
      .cfg_i            (cfg),
      .req_valid_i      (mrg_req_valid),
      .req_i            (mrg_req),
      .res_valid_o      (mrg_res_valid),
      .res_o            (mrg_res),
      .skip_start_i     (mrg_skip_start),
      .skip_cfg_i       (mrg_skip_cfg),
      .skip_stat_valid_i(mrg_skip_stat_valid),
      .skip_stat_i      (mrg_skip_stat),
      .skip_done_o      (mrg_skip_done),
      .skip_res_o       (mrg_skip_res)
  );

  alr_md u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .clear_i              (clear),
      .cfg_i                (cfg),
      .slot_start_i         (slot_start),
      .tokens_i             (tokens),
      .done_o               (done),
      .info_s2_i            (info_s2),
      .ime_res_valid_i      (ime_valid),
      .ime_res_i            (ime),
      .intra_res_valid_i    (intra_valid),
      .intra_res_i          (intra),
      .rc_res_valid_i       (rc_valid),
      .rc_res_i             (rc),
      .src_rd_valid_o       (src_rd_valid),
      .src_rd_o             (src_rd),
      .src_data_valid_i     (src_data_valid),
      .src_data_i           (src_data),
      .ringb_release_o      (ringb_release),
      .fme_cmd_valid_o      (fme_cmd_valid),
      .fme_cmd_ready_i      (fme_cmd_ready),
      .fme_cmd_o            (fme_cmd),
      .fme_pred_valid_i     (fme_pred_valid),
      .fme_pred_i           (fme_pred),
      .fme_pred_last_i      (fme_pred_last),
      .fme_stat_valid_i     (fme_stat_valid),
      .fme_stat_i           (fme_stat),
      .fme_refine_valid_i   (fme_refine_valid),
      .fme_refine_i         (fme_refine),
      .ipred_cmd_valid_o    (ipred_cmd_valid),
      .ipred_cmd_ready_i    (ipred_cmd_ready),
      .ipred_cmd_o          (ipred_cmd),
      .ipred_beat_valid_i   (ipred_beat_valid),
      .ipred_beat_i         (ipred_beat),
      .ipred_beat_last_i    (ipred_beat_last),
      .tqf_cmd_valid_o      (tqf_cmd_valid),
      .tqf_cmd_ready_i      (tqf_cmd_ready),
      .tqf_cmd_o            (tqf_cmd),
      .tqf_in_valid_o       (tqf_in_valid),
      .tqf_in_ready_i       (tqf_in_ready),
      .tqf_in_o             (tqf_in),
      .tqf_in_last_o        (tqf_in_last),
      .tqf_out_valid_i      (tqf_out_valid),
      .tqf_out_i            (tqf_out),
      .tqf_out_last_i       (tqf_out_last),
      .tqf_stat_valid_i     (tqf_stat_valid),
      .tqf_stat_i           (tqf_stat),
      .tqi_cmd_valid_o      (tqi_cmd_valid),
      .tqi_cmd_ready_i      (tqi_cmd_ready),
      .tqi_cmd_o            (tqi_cmd),
      .tqi_in_valid_o       (tqi_in_valid),
      .tqi_in_ready_i       (tqi_in_ready),
      .tqi_in_o             (tqi_in),
      .tqi_in_last_o        (tqi_in_last),
      .tqi_release_valid_o  (tqi_release_valid),
      .tqi_release_ready_i  (1'b1),
      .tqi_out_valid_i      (tqi_out_valid),
      .tqi_out_i            (tqi_out),
      .tqi_out_last_i       (tqi_out_last),
      .syn_rd_valid_i       (syn_rd_valid),
      .syn_rd_bank_i        (syn_rd_bank),
      .syn_rd_idx_i         (syn_rd_idx),
      .syn_rd_cu_o          (syn_rd_cu),
      .ctu_syn_o            (ctu_syn),
      .coef_rd_valid_i      (coef_rd_valid),
      .coef_rd_i            (coef_rd),
      .coef_rd_data_o       (coef_rd_data),
      .rec_rd_valid_i       (rec_rd_valid),
      .rec_rd_i             (rec_rd),
      .rec_rd_data_o        (rec_rd_data),
      .dbk_edge_o           (dbk_edge),
      .mv_wr_req_valid_o    (mv_req_valid),
      .mv_wr_req_ready_i    (mv_req_ready),
      .mv_wr_req_o          (mv_req),
      .mv_wr_beat_valid_o   (mv_beat_valid),
      .mv_wr_beat_ready_i   (mv_beat_ready),
      .mv_wr_beat_o         (mv_beat),
      .mv_wr_resp_valid_i   (mv_resp_valid),
      .mv_wr_resp_err_i     (mv_resp_err),
      .mrg_req_valid_o      (mrg_req_valid),
      .mrg_req_o            (mrg_req),
      .mrg_res_valid_i      (mrg_res_valid),
      .mrg_res_i            (mrg_res),
      .mrg_skip_start_o     (mrg_skip_start),
      .mrg_skip_cfg_o       (mrg_skip_cfg),
      .mrg_skip_stat_valid_o(mrg_skip_stat_valid),
      .mrg_skip_stat_o      (mrg_skip_stat),
      .mrg_skip_done_i      (mrg_skip_done),
      .mrg_skip_res_i       (mrg_skip_res)
  );

  function automatic int unsigned hash(input int unsigned a, input int unsigned b);
    int unsigned h;
    h = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15) * 32'h85EB_CA6B;
    h = h ^ (h >> 13);
    return h;
  endfunction

  // Source port: two cycles of latency
  src_rd_t src_q1;
  logic    src_v1;
  int unsigned cur_ctu;

  always_ff @(posedge clk) begin
    src_v1 <= src_rd_valid;
    src_q1 <= src_rd;
    src_data_valid <= src_v1;
    for (int i = 0; i < CtuSize; i++) begin
      src_data[i] <= PixW'(hash(cur_ctu * 64 + src_q1.comp * 32 + src_q1.row, i) % 200 + 20);
    end
  end

  // Interpolator model: commands in order, fixed latency, beats then result
  typedef struct {
    fme_cmd_t cmd;
    int       ready_at;
  } fme_job_t;
  fme_job_t fme_jobs[$];
  int cycle = 0;
  int fme_beat = 0;
  int fme_comp = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic logic fme_in_window(input fme_cmd_t c);
    return (c.mv.x > -16'sd96) && (c.mv.x < 16'sd96) && (c.mv.y > -16'sd64) && (c.mv.y < 16'sd64);
  endfunction

  function automatic int fme_beats(input int w, input int h);
    return (w * h + 31) / 32;
  endfunction

  // Ring B reads of a block, which set the pace of a refinement step
  function automatic int fme_reads(input int w, input int h);
    return ((w + 15) / 16) * (h / 4 + 2);
  endfunction

  function automatic fme_cmd_t refine_point(input fme_cmd_t c, input int k);
    fme_cmd_t p;
    int step;
    step = c.quarter_step ? 1 : 2;
    p = c;
    p.op = FmeOpSatdLuma;
    p.mv.x = c.mv.x + 16'(step * (k % 3 - 1));
    p.mv.y = c.mv.y + 16'(step * (k / 3 - 1));
    return p;
  endfunction

  always_ff @(posedge clk) begin
    fme_pred_valid <= 1'b0;
    fme_pred_last <= 1'b0;
    fme_stat_valid <= 1'b0;
    fme_refine_valid <= 1'b0;
    fme_cmd_ready <= ($urandom % 4) != 0;
    if (fme_cmd_valid && fme_cmd_ready) begin
      int ready_at;
      ready_at = cycle + 6;
      if (fme_cmd.op == FmeOpRefine) begin
        ready_at += 9 * fme_reads(fme_cmd.w, fme_cmd.h);
        refine_cmds++;
      end
      fme_jobs.push_back('{cmd: fme_cmd, ready_at: ready_at});
    end
    if (fme_jobs.size() != 0 && fme_jobs[0].ready_at <= cycle) begin
      fme_cmd_t c;
      int n;
      c = fme_jobs[0].cmd;
      if (c.op == FmeOpRefine) begin
        // Nine points, then the centre's own result as for a SATD command
        fme_refine_valid  <= 1'b1;
        fme_refine.center <= c.mv;
        for (int k = 0; k < RefinePoints; k++) begin
          fme_cmd_t p;
          p = refine_point(c, k);
          fme_refine.in_window[k] <= fme_in_window(p);
          fme_refine.satd[k] <= fme_in_window(
              p
          ) ? 24'(hash(
              p.mv, p.x * 64 + p.y
          ) % (64 * p.w) + 16 * p.w) : '0;
        end
        fme_jobs[0].ready_at = cycle + 1;
        fme_jobs[0].cmd.op   = FmeOpSatdLuma;
      end else if (c.op == FmeOpSatdLuma || !fme_in_window(c)) begin
        fme_stat_valid <= 1'b1;
        fme_stat.in_window <= fme_in_window(c);
        fme_stat.satd <= (worst_case || split_favoured) ? 24'(64 * c.w) : 24'(hash(
            c.mv, c.x * 64 + c.y
        ) % (64 * c.w));
        fme_stat.mv <= c.mv;
        fme_stat.cost <= '0;
        void'(fme_jobs.pop_front());
      end else begin
        n = (c.op == FmeOpPredChroma) ? fme_beats(c.w / 2, c.h / 2) : fme_beats(c.w, c.h);
        fme_pred_valid <= 1'b1;
        for (int i = 0; i < CtuSize; i++) begin
          fme_pred[i] <= PixW'(hash(c.mv + fme_beat, i + fme_comp) % 200 + 20);
        end
        if (fme_beat == n - 1) begin
          fme_beat <= 0;
          if (c.op == FmeOpPredChroma && fme_comp == 0) begin
            fme_comp <= 1;
          end else begin
            fme_comp <= 0;
            fme_pred_last <= 1'b1;
            fme_jobs[0].ready_at = cycle + 1;
            fme_jobs[0].cmd.op   = FmeOpSatdLuma;
          end
        end else begin
          fme_beat <= fme_beat + 1;
        end
      end
    end
    // A soft reset drops every command, as the engine's contract asks
    if (clear) begin
      fme_jobs.delete();
      fme_beat <= 0;
      fme_comp <= 0;
      fme_pred_valid <= 1'b0;
      fme_stat_valid <= 1'b0;
      fme_refine_valid <= 1'b0;
    end
  end

  // Intra prediction model: pipelined, first beat 6 cycles after the command
  typedef struct {
    ipred_cmd_t cmd;
    int         ready_at;
  } ip_job_t;
  ip_job_t ip_jobs[$];
  int ip_beat = 0;
  int ip_next_free = 0;

  always_ff @(posedge clk) begin
    ipred_beat_valid <= 1'b0;
    ipred_beat_last  <= 1'b0;
    ipred_cmd_ready  <= ($urandom % 8) != 0;
    if (ipred_cmd_valid && ipred_cmd_ready) begin
      int size;
      int start;
      size  = 1 << ipred_cmd.log2_size;
      start = (cycle + 6 > ip_next_free) ? cycle + 6 : ip_next_free;
      ip_jobs.push_back('{cmd: ipred_cmd, ready_at: start});
      ip_next_free = start + fme_beats(size, size);
    end
    if (ip_jobs.size() != 0 && ip_jobs[0].ready_at <= cycle) begin
      int size;
      int n;
      size = 1 << ip_jobs[0].cmd.log2_size;
      n = fme_beats(size, size);
      ipred_beat_valid <= 1'b1;
      for (int i = 0; i < CtuSize; i++) begin
        ipred_beat[i] <= (size == 4 && i >= 16) ? '0 :
            PixW'(hash(ip_jobs[0].cmd.mode, i + ip_beat) % 200 + 20);
      end
      if (ip_beat == n - 1) begin
        ip_beat <= 0;
        ipred_beat_last <= 1'b1;
        void'(ip_jobs.pop_front());
      end else begin
        ip_beat <= ip_beat + 1;
      end
    end
    if (clear) begin
      ip_jobs.delete();
      ip_beat <= 0;
      ip_next_free = 0;
      ipred_beat_valid <= 1'b0;
    end
  end

  // Quantizer model: level = residual / 8, inverse = level * 8
  typedef struct {
    tq_cmd_t    cmd;
    coef_beat_t beats[$];
    int         ready_at;
  } tq_job_t;
  tq_job_t fwd_jobs[$];
  tq_job_t fwd_done[$];
  tq_job_t inv_jobs[$];
  tq_job_t inv_done[$];
  int fwd_out_beat = 0;
  int inv_out_beat = 0;

  function automatic int tq_beats(input logic [2:0] log2_size);
    return (log2_size == 3'd2) ? 1 : (1 << (2 * log2_size)) / 32;
  endfunction

  // A 4x4 block takes the short path's latencies of the Transform page: its
  // levels 6 cycles after its residual beat, its statistics 7 cycles after its
  // level beat and its residual 5 cycles after its level beat. A larger
  // block's statistics leave in the cycle after its last level beat. Every
  // block's statistics leave in block order.
  typedef struct {
    tq_stat_t stat;
    int       due;
  } tq_stat_job_t;
  tq_stat_job_t fwd_stats[$];
  int last_stat_due = 0;

  always_ff @(posedge clk) begin
    tq_job_t j;
    tqf_cmd_ready  <= ($urandom % 4) != 0;
    tqf_in_ready   <= ($urandom % 5) != 0;
    tqi_cmd_ready  <= ($urandom % 4) != 0;
    tqi_in_ready   <= ($urandom % 5) != 0;
    tqf_out_valid  <= 1'b0;
    tqf_out_last   <= 1'b0;
    tqf_stat_valid <= 1'b0;
    tqi_out_valid  <= 1'b0;
    tqi_out_last   <= 1'b0;

    if (tqf_cmd_valid && tqf_cmd_ready) begin
      j.cmd = tqf_cmd;
      j.beats = {};
      j.ready_at = 0;
      fwd_jobs.push_back(j);
    end
    if (tqf_in_valid && tqf_in_ready) begin
      coef_beat_t b;
      int idx;
      idx = fwd_jobs.size() - 1;
      for (int k = 0; k < fwd_jobs.size(); k++) begin
        if (fwd_jobs[k].beats.size() < tq_beats(fwd_jobs[k].cmd.log2_size)) begin
          idx = k;
          break;
        end
      end
      for (int i = 0; i < CtuSize; i++) begin
        b[i] = CoefW'($signed(tqf_in[i]) / 8);
        if (split_favoured) begin
          b[i] = (fwd_jobs[idx].beats.size() == 0 && i < 3) ? CoefW'(2) : '0;
        end
      end
      fwd_jobs[idx].beats.push_back(b);
      if (tqf_in_last) begin
        if (fwd_jobs[idx].beats.size() != tq_beats(fwd_jobs[idx].cmd.log2_size)) begin
          $error("forward block with %0d beats", fwd_jobs[idx].beats.size());
        end
        fwd_jobs[idx].ready_at = cycle +
            ((fwd_jobs[idx].cmd.log2_size == 3'd2) ? 5 : 9 + tq_beats(fwd_jobs[idx].cmd.log2_size));
        fwd_done.push_back(fwd_jobs[idx]);
        fwd_jobs.delete(idx);
      end
    end
    if (fwd_done.size() != 0 && fwd_done[0].ready_at <= cycle) begin
      tqf_out_valid <= 1'b1;
      tqf_out <= fwd_done[0].beats[fwd_out_beat];
      if (fwd_out_beat == fwd_done[0].beats.size() - 1) begin
        tqf_out_last <= 1'b1;
        fwd_out_beat <= 0;
        fwd_done[0].ready_at = cycle + 100000;
      end else begin
        fwd_out_beat <= fwd_out_beat + 1;
      end
    end else if (fwd_done.size() != 0 && fwd_done[0].ready_at >= cycle + 50000) begin
      int nz;
      int abs_sum;
      int max_abs;
      nz = 0;
      abs_sum = 0;
      max_abs = 0;
      foreach (fwd_done[0].beats[b]) begin
        for (int i = 0; i < CtuSize; i++) begin
          int v;
          v = $signed(fwd_done[0].beats[b][i]);
          if (v != 0) nz++;
          abs_sum += (v < 0) ? -v : v;
          if (((v < 0) ? -v : v) > max_abs) max_abs = (v < 0) ? -v : v;
        end
      end
      begin
        tq_stat_job_t s;
        s.stat = '0;
        s.stat.num_nz = 11'(nz);
        s.stat.abs_sum = 20'(abs_sum);
        s.stat.cbf = (nz != 0);
        s.stat.pzb = (nz <= 2) && (max_abs <= 1);
        s.stat.distortion = 40'(hash(nz, abs_sum) % 4096);
        if (split_favoured) begin
          s.stat.distortion = 40'(1000) << (3 * (fwd_done[0].cmd.log2_size - 2) +
                                            (fwd_done[0].cmd.intra ? 2 : 0));
        end
        s.due = cycle + ((fwd_done[0].cmd.log2_size == 3'd2) ? 6 : 0);
        if (s.due <= last_stat_due) s.due = last_stat_due + 1;
        last_stat_due = s.due;
        fwd_stats.push_back(s);
      end
      void'(fwd_done.pop_front());
    end
    if (fwd_stats.size() != 0 && fwd_stats[0].due <= cycle) begin
      tqf_stat_valid <= 1'b1;
      tqf_stat <= fwd_stats[0].stat;
      void'(fwd_stats.pop_front());
    end

    if (tqi_cmd_valid && tqi_cmd_ready) begin
      j.cmd = tqi_cmd;
      j.beats = {};
      j.ready_at = 0;
      inv_jobs.push_back(j);
    end
    if (tqi_in_valid && tqi_in_ready) begin
      coef_beat_t b;
      int idx;
      idx = -1;
      for (int k = 0; k < inv_jobs.size(); k++) begin
        if (inv_jobs[k].beats.size() < tq_beats(inv_jobs[k].cmd.log2_size)) begin
          idx = k;
          break;
        end
      end
      if (idx < 0) begin
        $error("inverse beat without a command");
      end else begin
        for (int i = 0; i < CtuSize; i++) begin
          b[i] = CoefW'($signed(tqi_in[i]) * 8);
        end
        inv_jobs[idx].beats.push_back(b);
        if (tqi_in_last) begin
          inv_jobs[idx].ready_at = cycle + ((inv_jobs[idx].cmd.log2_size == 3'd2) ? 4 :
              9 + tq_beats(inv_jobs[idx].cmd.log2_size));
          inv_done.push_back(inv_jobs[idx]);
          inv_jobs.delete(idx);
        end
      end
    end
    if (inv_done.size() != 0 && inv_done[0].ready_at <= cycle) begin
      tqi_out_valid <= 1'b1;
      tqi_out <= inv_done[0].beats[inv_out_beat];
      if (inv_out_beat == inv_done[0].beats.size() - 1) begin
        tqi_out_last <= 1'b1;
        inv_out_beat <= 0;
        void'(inv_done.pop_front());
      end else begin
        inv_out_beat <= inv_out_beat + 1;
      end
    end
    if (clear) begin
      fwd_jobs.delete();
      fwd_done.delete();
      fwd_stats.delete();
      inv_jobs.delete();
      inv_done.delete();
      fwd_out_beat   <= 0;
      inv_out_beat   <= 0;
      tqf_out_valid  <= 1'b0;
      tqf_stat_valid <= 1'b0;
      tqi_out_valid  <= 1'b0;
    end
  end

  // One release per inverse block, counted again after a soft reset
  always_ff @(posedge clk) begin
    if (clear) begin
      releases <= 0;
      inverse_blocks <= 0;
    end else begin
      releases <= releases + int'(tqi_release_valid);
      inverse_blocks <= inverse_blocks + int'(tqi_cmd_valid && tqi_cmd_ready);
    end
  end

  // Motion field memory
  always_ff @(posedge clk) begin
    mv_req_ready  <= ($urandom % 2) != 0;
    mv_beat_ready <= ($urandom % 2) != 0;
    mv_resp_valid <= mv_beat_valid && mv_beat_ready;
    mv_resp_err   <= 1'b0;
  end

  // S1 result stimulus
  task automatic make_results(input int unsigned ctu, input bit intra_pic);
    ime = '0;
    intra = '0;
    rc = '0;
    ime.split32 = 1'(hash(ctu, 1) % 4 != 0);
    ime.split16 = 4'(hash(ctu, 2));
    for (int n = 0; n < NumCuNodes; n++) begin
      int p;
      p = hash(ctu, 10 + n) % 8;
      if (n >= 5 && p > 2) p = 0;
      if (p == 3) p = 0;
      ime.part[n] = part_mode_e'(p);
      for (int k = 0; k < 2; k++) begin
        ime.pu_mv[n][k].x = 16'(4 * (int'(hash(ctu, 40 + 2 * n + k) % 17) - 8));
        ime.pu_mv[n][k].y = 16'(4 * (int'(hash(ctu, 90 + 2 * n + k) % 9) - 4));
      end
    end
    intra.split32 = 1'(hash(ctu, 3) % 3 != 0);
    intra.split16 = 4'(hash(ctu, 4));
    intra.nxn = 16'(hash(ctu, 5));
    for (int c = 0; c < 3; c++) begin
      intra.cand32[c] = 6'(hash(ctu, 200 + c) % 35);
      for (int i = 0; i < 4; i++) intra.cand16[i][c] = 6'(hash(ctu, 210 + 3 * i + c) % 35);
      for (int i = 0; i < 16; i++) intra.cand8[i][c] = 6'(hash(ctu, 230 + 3 * i + c) % 35);
      for (int i = 0; i < NumPu4; i++) intra.cand4[i][c] = 6'(hash(ctu, 300 + 3 * i + c) % 35);
    end
    rc.ctu_qp = 7'sd30;
    for (int g = 0; g < NumQg; g++) rc.qg_qp[g] = 7'(28 + hash(ctu, 500 + g) % 5);
    rc.ime_lambda = 16'd96;
    rc.md_lambda  = 24'd2335;
    rc.bit_allow  = '1;
    if (worst_case) begin
      ime.split32 = 1'b1;
      ime.split16 = '1;
      intra.split32 = 1'b1;
      intra.split16 = '1;
      intra.nxn = '1;
    end
    if (split_favoured) begin
      ime.split32 = 1'b1;
      ime.split16 = '0;
      for (int n = 1; n < 5; n++) begin
        ime.part[n] = (ime.part[n] == Part2Nx2N) ? Part2NxN : ime.part[n];
      end
    end
    if (intra_pic) begin
      ime = '0;
    end
  endtask

  // Record checks
  task automatic check_ctu(input int unsigned ctu, input logic [1:0] bank, input bit intra_pic);
    ctu_syn_t c;
    c = ctu_syn[bank];
    if (c.num_cu == 0 || c.num_cu > 16) begin
      $error("ctu %0d: num_cu %0d", ctu, c.num_cu);
      errors++;
    end
    if (c.bin_bound > 16'd2850) begin
      $error("ctu %0d: bin bound %0d over the budget", ctu, c.bin_bound);
      errors++;
    end
    for (int k = 0; k < c.num_cu; k++) begin
      cu_syn_t r;
      @(negedge clk);
      syn_rd_valid = 1'b1;
      syn_rd_bank  = bank;
      syn_rd_idx   = 4'(k);
      @(negedge clk);
      syn_rd_valid = 1'b0;
      r = syn_rd_cu;
      if ($isunknown(r)) begin
        $error("ctu %0d cu %0d: unknown bits in the record", ctu, k);
        errors++;
      end
      if (r.log2_size < 3 || r.log2_size > 5) begin
        $error("ctu %0d cu %0d: log2_size %0d", ctu, k, r.log2_size);
        errors++;
      end
      if (intra_pic && r.pred != PredIntra) begin
        $error("ctu %0d cu %0d: not intra in an I picture", ctu, k);
        errors++;
      end
      if (r.pred == PredIntra && (r.merge_flag != 0 || r.mvd != 0 || r.mv != 0 || r.mvp_flag != 0)) begin
        $error("ctu %0d cu %0d: intra CU with motion fields", ctu, k);
        errors++;
      end
      if (r.pred != PredIntra && (r.luma_mode != 0 || r.prev_intra_flag != 0 || r.chroma_pred_mode != 0)) begin
        $error("ctu %0d cu %0d: inter CU with intra fields", ctu, k);
        errors++;
      end
      if (r.pred == PredSkip && (r.cbf_luma != 0 || r.cbf_cb || r.cbf_cr || r.qp_delta_coded ||
                                 r.rqt_root_cbf || r.merge_flag != 2'b01)) begin
        $error("ctu %0d cu %0d: skip CU with residual or no merge", ctu, k);
        errors++;
      end
      if (r.pred == PredInter && r.part == Part2Nx2N && (r.mv[1] != 0 || r.merge_flag[1] || r.mvd[1] != 0)) begin
        $error("ctu %0d cu %0d: second PU fields on a 2Nx2N CU", ctu, k);
        errors++;
      end
      if (r.pred == PredInter && r.part == Part2Nx2N && r.merge_flag[0] && !r.rqt_root_cbf) begin
        $error("ctu %0d cu %0d: merge 2Nx2N without residual is not coded as skip", ctu, k);
        errors++;
      end
      if (r.pred == PredInter && r.rqt_root_cbf != ((r.cbf_luma != 0) || r.cbf_cb || r.cbf_cr)) begin
        $error("ctu %0d cu %0d: rqt_root_cbf does not match the cbfs", ctu, k);
        errors++;
      end
      if (r.qp_delta_coded && !(r.cbf_luma != 0 || r.cbf_cb || r.cbf_cr)) begin
        $error("ctu %0d cu %0d: QP delta coded without residual", ctu, k);
        errors++;
      end
      if ((r.cbf_cb[3:1] != 0 || r.cbf_cr[3:1] != 0) &&
          !(r.pred == PredInter && r.part != Part2Nx2N && r.log2_size > 3)) begin
        $error("ctu %0d cu %0d: chroma cbfs past TU 0 on a CU with one chroma TU", ctu, k);
        errors++;
      end
      if (r.pred == PredInter && r.part != Part2Nx2N && r.log2_size > 3 &&
          (r.cbf_cb[3:1] != 0 || r.cbf_cr[3:1] != 0)) begin
        split_chroma_cbfs++;
      end
      if (r.pred == PredIntra && r.part == PartNxN && r.log2_size != 3) begin
        $error("ctu %0d cu %0d: NxN above 8x8", ctu, k);
        errors++;
      end
    end
  endtask

  // Slot driver
  int unsigned slot_cycles;
  int unsigned worst = 0;

  task automatic run_frame(input bit intra_pic, input int frame, input int clear_ctu = -1);
    cfg.slice_type = intra_pic ? SliceI : SliceP;
    cfg.idr = intra_pic;
    for (int s = 0; s <= NumCtus; s++) begin
      int unsigned ctu_s1;
      int unsigned ctu_s2;
      ctu_s1 = s;
      ctu_s2 = s - 1;
      @(negedge clk);
      tokens = '0;
      if (s < NumCtus) begin
        tokens[1].valid = 1'b1;
        tokens[1].sres_bank = 2'((frame * NumCtus + ctu_s1) % 3);
      end
      if (s > 0) begin
        tokens[2].valid = 1'b1;
        tokens[2].ctu_x = CtuColW'(ctu_s2 % CtuCols);
        tokens[2].ctu_y = CtuRowW'(ctu_s2 / CtuCols);
        tokens[2].ctu_idx = CtuIdxW'(ctu_s2);
        tokens[2].frame_first = (ctu_s2 == 0);
        tokens[2].row_first = (ctu_s2 % CtuCols == 0);
        tokens[2].src_bank = 2'((frame * NumCtus + ctu_s2) % 4);
        tokens[2].sres_bank = 2'((frame * NumCtus + ctu_s2) % 3);
        tokens[2].rec_bank = 1'((frame * NumCtus + ctu_s2) % 2);
        tokens[2].syn_bank = 2'((frame * NumCtus + ctu_s2) % 3);
        cur_ctu = ctu_s2;
        info_s2 = '0;
        // Window of a zero predictor, which holds every vector that the engine model above
        // takes as in the window
        info_s2.win_x = 13'(32 * int'(ctu_s2 % CtuCols) - 36);
        info_s2.win_y = 13'(32 * int'(ctu_s2 / CtuCols) - 20);
        for (int k = 0; k < 6; k++) begin
          info_s2.col[k].avail = 1'(hash(seed + ctu_s2, 700 + k) % 2);
          info_s2.col[k].mv.x  = 16'(int'(hash(seed + ctu_s2, 710 + k) % 33) - 16);
          info_s2.col[k].mv.y  = 16'(int'(hash(seed + ctu_s2, 720 + k) % 17) - 8);
        end
      end
      slot_start = 1'b1;
      @(negedge clk);
      slot_start = 1'b0;
      if (s < NumCtus) begin
        make_results(seed * 7919 + frame * 100 + ctu_s1, intra_pic);
        ime_valid = 1'b1;
        intra_valid = 1'b1;
        rc_valid = 1'b1;
        @(negedge clk);
        ime_valid = 1'b0;
        intra_valid = 1'b0;
        rc_valid = 1'b0;
      end
      if (s > 0 && int'(ctu_s2) == clear_ctu) begin
        // Soft reset in the middle of the CTU; the frame is abandoned
        repeat (300) @(posedge clk);
        @(negedge clk);
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
        $display("frame %0d ctu %0d: cleared in mid-CTU", frame, ctu_s2);
        return;
      end
      if (s > 0) begin
        slot_cycles = 0;
        while (!done && slot_cycles < SlotLimit) begin
          @(posedge clk);
          slot_cycles++;
        end
        if (!done) begin
          $error("frame %0d ctu %0d: no done after %0d cycles, sequencer in %s", frame, ctu_s2,
                 SlotLimit, u_dut.u_seq.state_q.name());
          errors++;
          $fatal(1, "hang");
        end
        if (slot_cycles > worst) worst = slot_cycles;
        $display("frame %0d ctu %0d: %0d cycles, %0d charged", frame, ctu_s2, slot_cycles,
                 u_dut.u_seq.u_budget.used);
        repeat (4) @(posedge clk);
        check_ctu(ctu_s2, tokens[2].syn_bank, intra_pic);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.width = PicDimW'(Width);
    cfg.height = PicDimW'(Height);
    cfg.ctu_cols = CtuColW'(CtuCols);
    cfg.ctu_rows = CtuRowW'(CtuRows);
    cfg.bit_depth = 4'd8;
    cfg.init_qp = 7'sd30;
    cfg.qg_depth = 2'd1;
    cfg.amp_en = 1'b1;
    cfg.tmvp_en = 1'b1;
    cfg.mv_wr_base = 40'h1000;
    cfg.mv_stride = 16'd64;
    tokens = '0;
    slot_start = 1'b0;
    ime_valid = 1'b0;
    intra_valid = 1'b0;
    rc_valid = 1'b0;
    syn_rd_valid = 1'b0;
    syn_rd_bank = '0;
    syn_rd_idx = '0;
    coef_rd_valid = 1'b0;
    coef_rd = '0;
    rec_rd_valid = 1'b0;
    rec_rd = '0;
    info_s2 = '0;
    cur_ctu = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    run_frame(1'b1, 0);
    run_frame(1'b0, 1);
    run_frame(1'b0, 2);

    // Sixteen 8x8 CUs everywhere, N×N in the I picture and no early skip
    worst_case = 1;
    run_frame(1'b1, 3);
    run_frame(1'b0, 4);

    // Main 10, a soft reset in mid-frame, then an IDR that starts in the
    // first cycle after the reset and a P picture with 8x8 quantization groups
    worst_case = 0;
    cfg.bit_depth = 4'd10;
    cfg.init_qp = 7'sd22;
    run_frame(1'b0, 5, 4);
    run_frame(1'b1, 6);
    cfg.qg_depth = 2'd2;
    run_frame(1'b0, 7);
    split_favoured = 1;
    run_frame(1'b0, 8);
    split_favoured = 0;
    $display("worst slot %0d cycles", worst);
    $display("split CUs with chroma cbf past TU 0: %0d", split_chroma_cbfs);
    $display("refinement commands: %0d", refine_cmds);
    $display("inverse blocks %0d, releases %0d", inverse_blocks, releases);
    if (releases != inverse_blocks) begin
      $error("every inverse block needs exactly one release");
      errors++;
    end
    if (refine_cmds == 0) begin
      $error("no refinement command was issued");
      errors++;
    end
    if (split_chroma_cbfs == 0) begin
      $error("no split inter CU coded chroma residual past its first TU");
      errors++;
    end
    wait (mrg_check_done);
    errors += mrg_check_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
