// S0 sequencer of alr_fetch. For each CTU it takes the predictor and window
// origin, allocates the window in both rings with group and row reuse, then walks
// the list of row reads (ROI, co-located motion, above line, and the window and
// source rows interleaved) through an address pipeline and a burst splitter.
// It reports done once every job has been unpacked and written.
`include "alr_assert.svh"

module alr_fetch_seq
  import alr_pkg::*;
  import alr_fetch_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  frame_cfg_t cfg_i,
    input  logic       frame_start_i,
    input  logic       slot_start_i,
    input  token_vec_t tokens_i,
    output logic       done_o,

    // IME vectors for later predictors
    input logic ime_res_valid_i,
    input mv_t  ime_ctu_mv_i,

    // Ring allocation
    input  logic      [SlotW-1:0] ringa_wr_ptr_i,
    input  logic      [SlotW-1:0] ringa_free_i,
    input  logic                  ringa_newest_valid_i,
    input  logic      [SlotW-1:0] ringa_newest_base_i,
    input  logic      [      2:0] ringa_windows_i,
    input  logic      [SlotW-1:0] ringb_wr_ptr_i,
    input  logic      [SlotW-1:0] ringb_free_i,
    input  logic                  ringb_newest_valid_i,
    input  logic      [SlotW-1:0] ringb_newest_base_i,
    input  logic      [      2:0] ringb_windows_i,
    output logic                  alloc_valid_o,
    output logic      [SlotW-1:0] alloc_base_a_o,
    output logic      [SlotW-1:0] alloc_base_b_o,
    output logic      [      2:0] alloc_phase_o,
    output logic      [SlotW-1:0] alloc_count_o,
    output logic                  alloc_reuse_o,
    output row_move_t             alloc_move_o,
    output row_move_t             alloc_chroma_move_o,

    // Jobs and read requests
    output logic     job_valid_o,
    input  logic     job_ready_i,
    output job_t     job_o,
    input  logic     job_done_i,
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    output axi_req_t rd_req_o,
    input  logic     raw_valid_i,
    input  unit_t    raw_i,
    input  logic     sink_idle_i,

    // CTU facts
    output ctu_info_t info_s1_o,
    output ctu_info_t info_s2_o
);

  localparam int unsigned WinLumaJobs = WinHeight;
  localparam int unsigned WinJobs = WinHeight + ChromaWinHeight;
  localparam int unsigned SrcJobs = CtuSize + CtuSize / 2;
  localparam int unsigned CadenceWin = 9;
  localparam int unsigned Cadence = 13;


  typedef enum logic [3:0] {
    SIdle,
    SStart,
    SPredictor,
    SAlloc,
    SJobs,
    SWait,
    SDone
  } state_e;

  typedef enum logic [2:0] {
    PhRoi,
    PhColMv,
    PhAbove,
    PhMain,
    PhEnd
  } phase_e;

  function automatic pos_t clamp_pos(input pos_t value, input pos_t low, input pos_t high);
    if (value < low) begin
      return low;
    end else if (value > high) begin
      return high;
    end
    return value;
  endfunction

  state_e     state_q;
  ctu_token_t token_q;
  pos_t       width;
  pos_t       height;
  pos_t       ctu_left;
  pos_t       ctu_top;
  logic       nv12;
  logic       temporal;

  assign width = pos_t'(cfg_i.width);
  assign height = pos_t'(cfg_i.height);
  assign ctu_left = pos_t'({token_q.ctu_x, 5'd0});
  assign ctu_top = pos_t'({token_q.ctu_y, 5'd0});
  assign nv12 = (cfg_i.fmt == FmtNv12);
  assign temporal = cfg_i.tmvp_en && !cfg_i.idr;

  // Refresh areas of the CTU
  logic                      refresh_on;
  logic        [CtuColW+1:0] band_end;
  logic        [CtuColW-1:0] next_x;
  logic                      limited_q;
  logic                      band_q;
  logic                      edge_q;
  logic signed [       12:0] limit_x_q;

  assign refresh_on = (cfg_i.slice_type == SliceP) && (cfg_i.refresh_width != '0);
  assign band_end = (CtuColW + 2)'(cfg_i.refresh_col) + (CtuColW + 2)'(cfg_i.refresh_width);
  assign next_x = tokens_i[0].ctu_x;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limited_q <= 1'b0;
      band_q    <= 1'b0;
      edge_q    <= 1'b0;
      limit_x_q <= '0;
    end else if ((state_q == SIdle) && slot_start_i) begin
      limited_q <= refresh_on && ((CtuColW + 1)'(next_x) < cfg_i.refresh_col);
      band_q <= refresh_on && ((CtuColW + 1)'(next_x) >= cfg_i.refresh_col) &&
          ((CtuColW + 2)'(next_x) < band_end);
      edge_q <= refresh_on && ((CtuColW + 2)'(next_x) + (CtuColW + 2)'(1) == band_end) &&
          ((CtuColW + 1)'(next_x) + (CtuColW + 1)'(1) < (CtuColW + 1)'(cfg_i.ctu_cols)) &&
          (tokens_i[0].ctu_y != '0);
      limit_x_q <= 13'({cfg_i.refresh_col, 5'd0}) - 13'sd8;
    end
  end

  // Predictor and window origin
  logic pmv_valid;
  pos_t pmv_x;
  pos_t pmv_y;
  pos_t win_x;
  pos_t win_y;
  pos_t win_x_q;
  pos_t win_y_q;
  pos_t pmv_x_q;
  pos_t pmv_y_q;

  alr_fetch_pmv u_pmv (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .frame_start_i  (frame_start_i),
      .width_i        (cfg_i.width),
      .height_i       (cfg_i.height),
      .ctu_cols_i     (cfg_i.ctu_cols),
      .idr_i          (cfg_i.idr),
      .limited_i      (limited_q),
      .limit_x_i      (limit_x_q),
      .token_s1_i     (tokens_i[1]),
      .ime_res_valid_i(ime_res_valid_i),
      .ime_ctu_mv_i   (ime_ctu_mv_i),
      .start_i        (state_q == SStart),
      .ctu_x_i        (token_q.ctu_x),
      .ctu_y_i        (token_q.ctu_y),
      .valid_o        (pmv_valid),
      .pmv_x_o        (pmv_x),
      .pmv_y_o        (pmv_y),
      .win_x_o        (win_x),
      .win_y_o        (win_y)
  );

  // Allocation with reuse of the previous window's groups and rows
  logic signed [GroupW-1:0] win_first;
  logic signed [GroupW-1:0] win_last;
  logic signed [GroupW-1:0] new_first;

  alr_fetch_alloc u_alloc (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear_i),
      .frame_start_i       (frame_start_i),
      .request_i           (state_q == SAlloc),
      .win_x_i             (win_x_q),
      .win_y_i             (win_y_q),
      .ringa_wr_ptr_i      (ringa_wr_ptr_i),
      .ringa_free_i        (ringa_free_i),
      .ringa_newest_valid_i(ringa_newest_valid_i),
      .ringa_newest_base_i (ringa_newest_base_i),
      .ringa_windows_i     (ringa_windows_i),
      .ringb_wr_ptr_i      (ringb_wr_ptr_i),
      .ringb_free_i        (ringb_free_i),
      .ringb_newest_valid_i(ringb_newest_valid_i),
      .ringb_newest_base_i (ringb_newest_base_i),
      .ringb_windows_i     (ringb_windows_i),
      .alloc_valid_o       (alloc_valid_o),
      .alloc_base_a_o      (alloc_base_a_o),
      .alloc_base_b_o      (alloc_base_b_o),
      .alloc_phase_o       (alloc_phase_o),
      .alloc_count_o       (alloc_count_o),
      .alloc_reuse_o       (alloc_reuse_o),
      .alloc_move_o        (alloc_move_o),
      .alloc_chroma_move_o (alloc_chroma_move_o),
      .win_first_o         (win_first),
      .win_last_o          (win_last),
      .new_first_o         (new_first)
  );

  // Window jobs of this CTU. Rows the window adds span all its groups from
  // its base, the other rows only its new groups from the fill start.
  logic signed [GroupW-1:0] job_win_first_q;
  logic signed [GroupW-1:0] job_new_first_q;
  logic signed [GroupW-1:0] job_win_last_q;
  logic        [ SlotW-1:0] job_base_a_q;
  logic        [ SlotW-1:0] job_base_b_q;
  logic        [ SlotW-1:0] job_fill_a_q;
  logic        [ SlotW-1:0] job_fill_b_q;
  row_move_t                job_move_q;
  row_move_t                job_chroma_move_q;
  logic                     job_win_any_q;
  logic                     new_row;
  logic signed [GroupW-1:0] row_first;

  // Job walk
  logic                     adv;
  phase_e                   phase_q;
  logic        [       1:0] sub_q;
  logic        [       6:0] win_index_q;
  logic        [       5:0] src_index_q;
  logic        [       3:0] cadence_q;
  logic                     gen_valid;
  logic                     take_window;
  logic                     take_source;
  logic                     roi_row_first;
  logic        [       1:0] roi_rows;

  assign roi_row_first = token_q.frame_first;
  assign roi_rows = !cfg_i.roi_en || (token_q.ctu_x != '0) ? 2'd0 : (roi_row_first ? 2'd2 : 2'd1);
  assign take_window = job_win_any_q && (win_index_q < 7'(WinJobs)) &&
                       ((cadence_q < 4'(CadenceWin)) || (src_index_q == 6'(SrcJobs)));
  assign take_source = !take_window && (src_index_q < 6'(SrcJobs));

  // Rows the window adds: the bottom rows after a move down, the top rows after
  // a move up, and every row of a fresh window
  always_comb begin
    int index;
    int rows;
    int move;
    if (win_index_q < 7'(WinLumaJobs)) begin
      index = int'(win_index_q);
      rows  = WinHeight;
      move  = int'(job_move_q);
    end else begin
      index = int'(win_index_q) - WinLumaJobs;
      rows  = ChromaWinHeight;
      move  = int'(job_chroma_move_q);
    end
    new_row   = ((move > 0) && (index + move >= rows)) || ((move < 0) && (index < -move)) ||
                (job_new_first_q == job_win_first_q);
    row_first = new_row ? job_win_first_q : job_new_first_q;
  end

  // Generated job: type, picture row, groups, then address parameters
  job_t                gen_job;
  logic [AxiAddrW-1:0] gen_base;
  logic [        15:0] gen_stride;
  pos_t                gen_row;
  logic [ PicDimW-1:0] gen_beat0;
  logic [         4:0] gen_beats;

  always_comb begin
    pos_t                     row;
    logic signed [GroupW-1:0] first;
    logic signed [GroupW-1:0] last;
    logic signed [GroupW-1:0] lo;
    logic signed [GroupW-1:0] hi;
    logic signed [GroupW-1:0] lo_beat;
    logic signed [GroupW-1:0] hi_beat;
    logic signed [GroupW-1:0] width_groups;
    pos_t                     luma_last;
    pos_t                     chroma_last;
    gen_valid = 1'b0;
    gen_job = '0;
    gen_base = '0;
    gen_stride = '0;
    gen_row = '0;
    gen_beat0 = '0;
    gen_beats = '0;
    row = '0;
    first = '0;
    last = '0;
    lo = '0;
    hi = '0;
    lo_beat = '0;
    hi_beat = '0;
    width_groups = GroupW'(width >>> 3);
    luma_last = height - 1'b1;
    chroma_last = (height >>> 1) - 1'b1;

    gen_job.two_per_beat = nv12;
    gen_job.bank = token_q.src_bank;
    gen_job.slot_a = new_row ? job_base_a_q : job_fill_a_q;
    gen_job.slot_b = new_row ? job_base_b_q : job_fill_b_q;

    case (phase_q)
      PhRoi: begin
        row = pos_t'(token_q.ctu_y) + ((roi_row_first && (sub_q == 2'd0)) ? pos_t'(0) : pos_t'(1));
        gen_valid = (2'(sub_q) < roi_rows) && (row < pos_t'(cfg_i.ctu_rows));
        gen_job.dest = DestRoi;
        gen_job.raw = 1'b1;
        gen_job.two_per_beat = 1'b0;
        gen_job.row = RingRowW'(row[0]);
        gen_base = cfg_i.roi_base;
        gen_stride = cfg_i.roi_stride;
        gen_beats = 5'((7'(cfg_i.ctu_cols) + 7'd15) >> 4);
        first = '0;
        last = GroupW'(gen_beats) - 1'b1;
      end
      PhColMv: begin
        row = pos_t'({token_q.ctu_y, 1'b0}) + pos_t'(sub_q[0]);
        gen_valid = temporal && (row < ((height + pos_t'(15)) >>> 4));
        gen_job.dest = DestColMv;
        gen_job.raw = 1'b1;
        gen_job.two_per_beat = 1'b0;
        gen_job.row = RingRowW'(sub_q[0]);
        gen_base = cfg_i.mv_rd_base;
        gen_stride = cfg_i.mv_stride;
        gen_beat0 = PicDimW'(token_q.ctu_x);
        gen_beats = (ctu_left + pos_t'(CtuSize) < width) ? 5'd2 : 5'd1;
        first = '0;
        last = GroupW'(gen_beats) - 1'b1;
      end
      PhAbove: begin
        gen_valid = 1'b1;
        row = (ctu_top == '0) ? '0 : ctu_top - 1'b1;
        gen_job.dest = DestAbove;
        gen_base = cfg_i.src_y_base;
        gen_stride = cfg_i.src_stride;
        first = GroupW'({token_q.ctu_x, 2'b00}) - 1'b1;
        last = GroupW'({token_q.ctu_x, 2'b00}) + GroupW'(7);
      end
      PhMain: begin
        gen_valid = take_source || (take_window && (row_first <= job_win_last_q));
        if (take_window && (win_index_q < 7'(WinLumaJobs))) begin
          row = clamp_pos(win_y_q + pos_t'(win_index_q), '0, luma_last);
          gen_job.dest = DestRingLuma;
          gen_job.row = RingRowW'(win_index_q);
          gen_base = cfg_i.ref_y_base;
          gen_stride = cfg_i.rec_stride;
          first = row_first;
          last = job_win_last_q;
        end else if (take_window) begin
          row = clamp_pos((win_y_q >>> 1) + pos_t'(win_index_q) - pos_t'(WinLumaJobs), '0,
                          chroma_last);
          gen_job.dest = DestRingChroma;
          gen_job.pair_pad = 1'b1;
          gen_job.row = RingRowW'(win_index_q);
          gen_base = cfg_i.ref_c_base;
          gen_stride = cfg_i.rec_stride;
          first = row_first;
          last = job_win_last_q;
        end else if (src_index_q < 6'(CtuSize)) begin
          row = clamp_pos(ctu_top + pos_t'(src_index_q), '0, luma_last);
          gen_job.dest = DestSrcLuma;
          gen_job.row = RingRowW'(src_index_q);
          gen_base = cfg_i.src_y_base;
          gen_stride = cfg_i.src_stride;
          first = GroupW'({token_q.ctu_x, 2'b00});
          last = first + GroupW'(3);
        end else begin
          row = clamp_pos((ctu_top >>> 1) + pos_t'(src_index_q) - pos_t'(CtuSize), '0, chroma_last);
          gen_job.dest = DestSrcChroma;
          gen_job.pair_pad = 1'b1;
          gen_job.row = RingRowW'(src_index_q - 6'(CtuSize));
          gen_base = cfg_i.src_c_base;
          gen_stride = cfg_i.src_stride;
          first = GroupW'({token_q.ctu_x, 2'b00});
          last = first + GroupW'(3);
        end
      end
      default: gen_valid = 1'b0;
    endcase

    // Fetched groups are the emitted ones clamped into the picture
    if (gen_job.raw) begin
      lo = first;
      hi = last;
    end else begin
      lo = (first < 0) ? '0 : (first >= width_groups) ? width_groups - 1'b1 : first;
      hi = (last < 0) ? '0 : (last >= width_groups) ? width_groups - 1'b1 : last;
      lo_beat = nv12 ? (lo >>> 1) : lo;
      hi_beat = nv12 ? (hi >>> 1) : hi;
      gen_beat0 = PicDimW'(lo_beat);
      gen_beats = 5'(hi_beat - lo_beat + 1'b1);
    end
    gen_job.first = first;
    gen_job.last = last;
    gen_job.clamp_lo = lo;
    gen_job.clamp_hi = hi;
    gen_row = row;
  end

  logic gen_step;
  assign gen_step = (state_q == SJobs) && adv && (phase_q != PhEnd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= PhRoi;
      sub_q       <= '0;
      win_index_q <= '0;
      src_index_q <= '0;
      cadence_q   <= '0;
    end else if (clear_i || (state_q != SJobs)) begin
      phase_q     <= PhRoi;
      sub_q       <= '0;
      win_index_q <= '0;
      src_index_q <= '0;
      cadence_q   <= '0;
    end else if (gen_step) begin
      case (phase_q)
        PhRoi: begin
          sub_q <= sub_q + 1'b1;
          if (sub_q == 2'd1) begin
            phase_q <= PhColMv;
            sub_q   <= '0;
          end
        end
        PhColMv: begin
          sub_q <= sub_q + 1'b1;
          if (sub_q == 2'd1) begin
            phase_q <= PhAbove;
            sub_q   <= '0;
          end
        end
        PhAbove: phase_q <= PhMain;
        PhMain: begin
          cadence_q <= (cadence_q == 4'(Cadence - 1)) ? '0 : cadence_q + 1'b1;
          if (take_window) begin
            win_index_q <= win_index_q + 1'b1;
          end else if (take_source) begin
            src_index_q <= src_index_q + 1'b1;
          end else begin
            phase_q <= PhEnd;
          end
        end
        default: phase_q <= PhEnd;
      endcase
    end
  end

  // Address pipeline: row times stride, then the sum
  logic                s1_valid_q;
  job_t                s1_job_q;
  logic [AxiAddrW-1:0] s1_base_q;
  logic [        15:0] s1_stride_q;
  logic [ PicDimW-1:0] s1_row_q;
  logic [ PicDimW-1:0] s1_beat0_q;
  logic [         4:0] s1_beats_q;
  logic                s2_valid_q;
  job_t                s2_job_q;
  logic [AxiAddrW-1:0] s2_base_q;
  logic [        26:0] s2_offset_q;
  logic [ PicDimW-1:0] s2_beat0_q;
  logic [         4:0] s2_beats_q;
  logic                split_valid_q;
  logic [AxiAddrW-1:0] split_addr_q;
  logic [         4:0] split_left_q;
  logic [         4:0] burst_beats;
  logic [         8:0] to_boundary;
  logic                split_last;

  assign to_boundary = 9'd256 - 9'(split_addr_q[11:4]);
  assign burst_beats = ({4'd0, split_left_q} <= to_boundary) ? split_left_q : 5'(to_boundary);
  assign split_last = (burst_beats == split_left_q);
  assign rd_req_valid_o = split_valid_q;
  assign rd_req_o.addr = split_addr_q;
  assign rd_req_o.len = 4'(burst_beats - 1'b1);
  assign adv = (!split_valid_q || (rd_req_ready_i && split_last)) && job_ready_i;
  assign job_valid_o = adv && s2_valid_q;
  assign job_o = s2_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_job_q      <= '0;
      s1_base_q     <= '0;
      s1_stride_q   <= '0;
      s1_row_q      <= '0;
      s1_beat0_q    <= '0;
      s1_beats_q    <= '0;
      s2_valid_q    <= 1'b0;
      s2_job_q      <= '0;
      s2_base_q     <= '0;
      s2_offset_q   <= '0;
      s2_beat0_q    <= '0;
      s2_beats_q    <= '0;
      split_valid_q <= 1'b0;
      split_addr_q  <= '0;
      split_left_q  <= '0;
    end else if (clear_i) begin
      s1_valid_q    <= 1'b0;
      s2_valid_q    <= 1'b0;
      split_valid_q <= 1'b0;
    end else begin
      if (adv) begin
        s1_valid_q  <= gen_step && gen_valid;
        s1_job_q    <= gen_job;
        s1_base_q   <= gen_base;
        s1_stride_q <= gen_stride;
        s1_row_q    <= PicDimW'(gen_row);
        s1_beat0_q  <= gen_beat0;
        s1_beats_q  <= gen_beats;
        s2_valid_q  <= s1_valid_q;
        s2_job_q    <= s1_job_q;
        s2_base_q   <= s1_base_q;
        s2_offset_q <= 27'(s1_row_q) * 27'(s1_stride_q);
        s2_beat0_q  <= s1_beat0_q;
        s2_beats_q  <= s1_beats_q;
        split_valid_q <= s2_valid_q;
        split_addr_q  <= s2_base_q + AxiAddrW'(s2_offset_q) + AxiAddrW'({s2_beat0_q, 4'd0});
        split_left_q  <= s2_beats_q;
      end else if (split_valid_q && rd_req_ready_i) begin
        split_valid_q <= !split_last;
        split_addr_q  <= split_addr_q + AxiAddrW'({burst_beats, 4'd0});
        split_left_q  <= split_left_q - burst_beats;
      end
    end
  end

  // Jobs in flight
  logic [5:0] jobs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q <= '0;
    end else if (clear_i) begin
      jobs_q <= '0;
    end else begin
      jobs_q <= jobs_q + 6'(job_valid_o && job_ready_i) - 6'(job_done_i);
    end
  end

  // Raw beats: co-located motion and ROI bytes
  ctu_info_t                    work_q;
  logic        [1:0][63:0][7:0] roi_line_q;
  logic signed [7:0]            roi_byte;

  function automatic col_mv_t col_entry(input logic [32:0] bytes, input logic in_picture);
    col_mv_t entry;
    entry.mv.x  = bytes[15:0];
    entry.mv.y  = bytes[31:16];
    entry.avail = bytes[32] && in_picture;
    if (!entry.avail) begin
      entry.mv = '0;
    end
    return entry;
  endfunction

  always_ff @(posedge clk_i) begin
    if (raw_valid_i && (raw_i.job.dest == DestRoi)) begin
      roi_line_q[raw_i.job.row[0]][raw_i.index[1:0]*16+:16] <= raw_i.beat;
    end
  end

  assign roi_byte = cfg_i.roi_en ? roi_line_q[token_q.ctu_y[0]][token_q.ctu_x] : '0;

  // Info banks, one per search-result bank
  ctu_info_t [SresBanks-1:0] info_q;
  logic                      odd_half_inside;

  assign odd_half_inside = (ctu_left + pos_t'(16) < width);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= SIdle;
      token_q           <= '0;
      win_x_q           <= '0;
      win_y_q           <= '0;
      pmv_x_q           <= '0;
      pmv_y_q           <= '0;
      job_win_first_q   <= '0;
      job_new_first_q   <= '0;
      job_win_last_q    <= '0;
      job_base_a_q      <= '0;
      job_base_b_q      <= '0;
      job_fill_a_q      <= '0;
      job_fill_b_q      <= '0;
      job_move_q        <= '0;
      job_chroma_move_q <= '0;
      job_win_any_q     <= 1'b0;
      work_q            <= '0;
      info_q            <= '0;
      done_o            <= 1'b0;
    end else if (clear_i) begin
      state_q <= SIdle;
      done_o  <= 1'b0;
    end else begin
      done_o <= 1'b0;
      case (state_q)
        SIdle: begin
          if (slot_start_i && tokens_i[0].valid) begin
            token_q <= tokens_i[0];
            state_q <= SStart;
          end
        end
        SStart:  state_q <= SPredictor;
        SPredictor: begin
          if (pmv_valid) begin
            pmv_x_q <= pmv_x;
            pmv_y_q <= pmv_y;
            win_x_q <= win_x;
            win_y_q <= win_y;
            state_q <= SAlloc;
          end
        end
        SAlloc: begin
          work_q                 <= '0;
          work_q.win_x           <= 13'(win_x_q);
          work_q.win_y           <= 13'(win_y_q);
          work_q.pmv.x           <= 16'({pmv_x_q, 2'b00});
          work_q.pmv.y           <= 16'({pmv_y_q, 2'b00});
          work_q.refresh_limited <= limited_q;
          work_q.refresh_limit_x <= limited_q ? limit_x_q : '0;
          work_q.in_refresh_band <= band_q;
          work_q.refresh_edge    <= edge_q;
          job_win_first_q        <= win_first;
          job_new_first_q        <= new_first;
          job_win_last_q         <= win_last;
          job_base_a_q           <= alloc_base_a_o;
          job_base_b_q           <= alloc_base_b_o;
          job_fill_a_q           <= ringa_wr_ptr_i;
          job_fill_b_q           <= ringb_wr_ptr_i;
          job_move_q             <= alloc_move_o;
          job_chroma_move_q      <= alloc_chroma_move_o;
          job_win_any_q          <= ((alloc_count_o != '0) || (alloc_move_o != '0)) && !cfg_i.idr;
          if (alloc_valid_o) begin
            state_q <= SJobs;
          end
        end
        SJobs: begin
          if (phase_q == PhEnd && !s1_valid_q && !s2_valid_q && !split_valid_q) begin
            state_q <= SWait;
          end
        end
        SWait: begin
          if ((jobs_q == '0) && sink_idle_i) begin
            state_q <= SDone;
          end
        end
        SDone: begin
          info_q[token_q.sres_bank] <= work_q;
          info_q[token_q.sres_bank].roi_offset <= (roi_byte > 8'sd51) ? 8'sd51 :
                                                  (roi_byte < -8'sd51) ? -8'sd51 : roi_byte;
          done_o <= 1'b1;
          state_q <= SIdle;
        end
        default: state_q <= SIdle;
      endcase

      // Co-located entries as their beats arrive
      if (raw_valid_i && (raw_i.job.dest == DestColMv)) begin
        if (raw_i.index == '0) begin
          work_q.col[raw_i.job.row[0]?2 : 0] <= col_entry(raw_i.beat[32:0], 1'b1);
          work_q.col[raw_i.job.row[0]?3 : 1] <= col_entry(raw_i.beat[96:64], odd_half_inside);
        end else begin
          work_q.col[raw_i.job.row[0]?5 : 4] <= col_entry(raw_i.beat[32:0], 1'b1);
        end
      end
    end
  end

  function automatic ctu_info_t info_of(input ctu_info_t [SresBanks-1:0] banks,
                                        input logic [1:0] bank);
    case (bank)
      2'd1:    return banks[1];
      2'd2:    return banks[2];
      default: return banks[0];
    endcase
  endfunction

  assign info_s1_o = info_of(info_q, tokens_i[1].sres_bank);
  assign info_s2_o = info_of(info_q, tokens_i[2].sres_bank);

  // Configuration fields this unit does not use
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.conf_right, cfg_i.conf_bottom, cfg_i.bit_depth,
                        cfg_i.poc, cfg_i.frame_num, cfg_i.init_qp, cfg_i.min_qp, cfg_i.max_qp,
                        cfg_i.rc_mode, cfg_i.aq_en, cfg_i.qg_depth, cfg_i.rc_frame_bits,
                        cfg_i.rc_ctu_bits, cfg_i.rc_peak_bits, cfg_i.sao_en, cfg_i.dbk_en,
                        cfg_i.amp_en,
                        cfg_i.stream_en, cfg_i.ring_en, cfg_i.rec_y_base, cfg_i.rec_c_base,
                        cfg_i.mv_wr_base, cfg_i.ring_base, cfg_i.ring_size, cfg_i.ring_restart,
                        tokens_i[3], tokens_i[4], token_q.ctu_idx, token_q.row_first,
                        token_q.row_last, token_q.frame_last, token_q.rec_bank, token_q.syn_bank,
                        token_q.sao_bank, token_q.valid, raw_i.pix, gen_row[15:PicDimW]};

  `ALR_ASSERT(slot_only_when_idle, slot_start_i && tokens_i[0].valid |-> (state_q == SIdle))
  `ALR_ASSERT(jobs_not_negative, job_done_i |-> (jobs_q != '0) || (job_valid_o && job_ready_i))
  `ALR_ASSERT(burst_len_range,
              rd_req_valid_o |-> (burst_beats != '0) && (burst_beats <= 5'(AxiMaxBurst)))
  `ALR_ASSERT_KNOWN(done_known, done_o)
  `ALR_ASSERT(info_bank_range, state_q == SDone |-> token_q.sres_bank < 2'(SresBanks))
  `ALR_COVER(cover_4k_split, split_valid_q && rd_req_ready_i && !split_last)

endmodule
