// Random check of alr_mrg inside the alr_md unit test: random PUs,
// neighbours, co-located entries and refresh bands against a behavioral model
// of the merge, AMVP, blocked-entry and skip-check rules
`timescale 1ns / 1ps

module mrg_check
  import alr_pkg::*;
  import alr_mrg_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned NumRequests = 20000;
  localparam int unsigned NumSkipChecks = 2000;
  int unsigned errors = 0;

  assign errors_o = errors;

  frame_cfg_t cfg;
  logic       req_valid;
  mrg_req_t   req;
  logic       res_valid;
  mrg_res_t   res;
  logic       skip_start;
  skip_cfg_t  skip_cfg;
  logic       skip_stat_valid;
  fme_stat_t  skip_stat;
  logic       skip_done;
  skip_res_t  skip_res;

  alr_mrg u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clear_i          (1'b0),
      .cfg_i            (cfg),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .res_valid_o      (res_valid),
      .res_o            (res),
      .skip_start_i     (skip_start),
      .skip_cfg_i       (skip_cfg),
      .skip_stat_valid_i(skip_stat_valid),
      .skip_stat_i      (skip_stat),
      .skip_done_o      (skip_done),
      .skip_res_o       (skip_res)
  );

  // Reference: merge list as the Merge and AMVP page states it
  function automatic mrg_res_t model(input mrg_req_t r, input frame_cfg_t c);
    mrg_res_t m;
    mv_t list[$];
    bit av[5];
    mv_t mv[5];
    bit a1;
    bit b1;
    bit take[5];
    bit col_ok;
    mv_t col;
    int bx;
    int by;
    int idx;
    mv_t amvp[$];
    bit have_a;
    bit have_b;
    mv_t va;
    mv_t vb;
    bit blocked;
    int merge_spatial;
    int amvp_spatial;

    m = '0;

    for (int n = 0; n < 5; n++) begin
      av[n] = r.nbr[n].avail;
      mv[n] = r.nbr[n].mv;
    end
    a1 = av[NbrA1] && !(r.part_idx && (r.part == PartNx2N || r.part == PartnLx2N ||
                                       r.part == PartnRx2N));
    b1 = av[NbrB1] && !(r.part_idx && (r.part == Part2NxN || r.part == Part2NxnU ||
                                       r.part == Part2NxnD));
    take[NbrA1] = a1;
    take[NbrB1] = b1 && !(a1 && mv[NbrB1] == mv[NbrA1]);
    take[NbrB0] = av[NbrB0] && !(b1 && mv[NbrB0] == mv[NbrB1]);
    take[NbrA0] = av[NbrA0] && !(a1 && mv[NbrA0] == mv[NbrA1]);
    take[NbrB2] = av[NbrB2] && !(a1 && mv[NbrB2] == mv[NbrA1]) && !(b1 && mv[NbrB2] == mv[NbrB1]) &&
        !(take[NbrA0] && take[NbrA1] && take[NbrB0] && take[NbrB1]);
    if (take[NbrA1]) list.push_back(mv[NbrA1]);
    if (take[NbrB1]) list.push_back(mv[NbrB1]);
    if (take[NbrB0]) list.push_back(mv[NbrB0]);
    if (take[NbrA0]) list.push_back(mv[NbrA0]);
    if (take[NbrB2]) list.push_back(mv[NbrB2]);

    // Temporal entry, blocked in the last refreshed CTU column when the
    // bottom-right sample lies in the unrefreshed columns
    col_ok = 0;
    col = '0;
    blocked = 0;
    merge_spatial = list.size();
    if (r.tmvp) begin
      bx = r.x + r.w;
      by = r.y + r.h;
      if (by < 32 && r.pic_x + bx < r.width && r.pic_y + by < r.height) begin
        blocked = c.slice_type == SliceP && c.refresh_width != 0 &&
            r.pic_x < 32 * c.refresh_col && r.pic_x + bx >= 32 * c.refresh_col;
        idx = (bx >= 32) ? 4 + by / 16 : (by / 16) * 2 + bx / 16;
        if (r.col[idx].avail) begin
          col_ok = 1;
          col = r.col[idx].mv;
        end
      end
      if (!col_ok) begin
        bx  = r.x + r.w / 2;
        by  = r.y + r.h / 2;
        idx = (by / 16) * 2 + bx / 16;
        if (r.col[idx].avail) begin
          col_ok = 1;
          col = r.col[idx].mv;
        end
      end
    end
    if (col_ok && list.size() < 5) list.push_back(col);
    while (list.size() < 5) list.push_back('0);
    for (int k = 0; k < 5; k++) m.merge[k] = list[k];
    if (blocked) m.merge_block[merge_spatial] = 1'b1;

    // AMVP
    have_a = av[NbrA0] || av[NbrA1];
    va = av[NbrA0] ? mv[NbrA0] : mv[NbrA1];
    have_b = av[NbrB0] || av[NbrB1] || av[NbrB2];
    vb = av[NbrB0] ? mv[NbrB0] : (av[NbrB1] ? mv[NbrB1] : mv[NbrB2]);
    if (!have_a) begin
      have_a = have_b;
      va = vb;
    end
    if (have_a && have_b && va != vb) begin
      amvp.push_back(va);
      amvp.push_back(vb);
    end else begin
      if (have_a) amvp.push_back(va);
      amvp_spatial = amvp.size();
      if (col_ok) amvp.push_back(col);
      if (blocked) m.amvp_block[amvp_spatial] = 1'b1;
    end
    while (amvp.size() < 2) amvp.push_back('0);
    m.amvp[0] = amvp[0];
    m.amvp[1] = amvp[1];
    return m;
  endfunction

  function automatic mv_t small_mv();
    mv_t v;
    v.x = 16'($urandom_range(0, 3) * 4 - 4);
    v.y = 16'($urandom_range(0, 2) * 4 - 4);
    return v;
  endfunction

  task automatic random_request(output mrg_req_t r, output frame_cfg_t c);
    int log2;
    int size;
    int cu_x;
    int cu_y;
    int p;
    int q;
    r = '0;
    log2 = $urandom_range(3, 5);
    size = 1 << log2;
    cu_x = (log2 == 5) ? 0 : $urandom_range(0, 32 / size - 1) * size;
    cu_y = (log2 == 5) ? 0 : $urandom_range(0, 32 / size - 1) * size;
    p = (log2 == 3) ? $urandom_range(0, 2) : $urandom_range(0, 7);
    if (p == 3) p = 0;
    r.part = part_mode_e'(p);
    r.part_idx = (p == 0) ? 1'b0 : 1'($urandom_range(0, 1));
    q = size / 4;
    r.x = 5'(cu_x);
    r.y = 5'(cu_y);
    r.w = 6'(size);
    r.h = 6'(size);
    unique case (r.part)
      Part2NxN: begin
        r.h = 6'(size / 2);
        if (r.part_idx) r.y = 5'(cu_y + size / 2);
      end
      PartNx2N: begin
        r.w = 6'(size / 2);
        if (r.part_idx) r.x = 5'(cu_x + size / 2);
      end
      Part2NxnU: begin
        r.h = 6'(r.part_idx ? size - q : q);
        if (r.part_idx) r.y = 5'(cu_y + q);
      end
      Part2NxnD: begin
        r.h = 6'(r.part_idx ? q : size - q);
        if (r.part_idx) r.y = 5'(cu_y + size - q);
      end
      PartnLx2N: begin
        r.w = 6'(r.part_idx ? size - q : q);
        if (r.part_idx) r.x = 5'(cu_x + q);
      end
      PartnRx2N: begin
        r.w = 6'(r.part_idx ? q : size - q);
        if (r.part_idx) r.x = 5'(cu_x + size - q);
      end
      default: begin
      end
    endcase
    r.pic_x = PicDimW'(32 * $urandom_range(0, 5));
    r.pic_y = PicDimW'(32 * $urandom_range(0, 5));
    r.width = PicDimW'(r.pic_x + 8 * $urandom_range(1, 12));
    r.height = PicDimW'(r.pic_y + 8 * $urandom_range(1, 12));
    r.tmvp = 1'($urandom_range(0, 3) != 0);
    // Refresh band of the picture, so that some CTUs sit in the last refreshed column
    c = '0;
    c.slice_type = ($urandom_range(0, 7) != 0) ? SliceP : SliceI;
    c.refresh_width = CtuColW'($urandom_range(0, 2));
    c.refresh_col = (CtuColW + 1)'($urandom_range(0, 6));
    for (int n = 0; n < 5; n++) begin
      r.nbr[n].avail = 1'($urandom_range(0, 2) != 0);
      r.nbr[n].mv = small_mv();
    end
    for (int k = 0; k < 6; k++) begin
      r.col[k].avail = 1'($urandom_range(0, 1));
      r.col[k].mv = small_mv();
    end
  endtask

  mrg_res_t    expect_q         [$];
  int unsigned blocked_seen = 0;
  bit          skip_seen;

  always @(posedge clk) begin
    if (skip_start) begin
      skip_seen <= 1'b0;
    end else if (skip_done) begin
      skip_seen <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (res_valid) begin
      mrg_res_t e;
      e = expect_q.pop_front();
      if (e.merge_block != '0) blocked_seen++;
      if (res !== e) begin
        errors++;
        if (errors < 10) begin
          $error("merge list mismatch: got %h expected %h", res, e);
        end
      end
    end
  end

  initial begin
    done_o = 1'b0;
    cfg = '0;
    req_valid = 1'b0;
    req = '0;
    skip_start = 1'b0;
    skip_cfg = '0;
    skip_stat_valid = 1'b0;
    skip_stat = '0;
    wait (rst_n);
    repeat (2) @(posedge clk);

    // Lists, one request a cycle with random gaps
    for (int n = 0; n < NumRequests; n++) begin
      mrg_req_t   r;
      frame_cfg_t c;
      random_request(r, c);
      @(negedge clk);
      req = r;
      cfg = c;
      req_valid = 1'b1;
      expect_q.push_back(model(r, c));
      if ($urandom_range(0, 3) == 0) begin
        @(negedge clk);
        req_valid = 1'b0;
      end
    end
    @(negedge clk);
    req_valid = 1'b0;
    repeat (5) @(posedge clk);
    if (expect_q.size() != 0) begin
      $error("%0d results missing", expect_q.size());
      errors++;
    end

    // Skip checks
    for (int n = 0; n < NumSkipChecks; n++) begin
      logic       [23:0] satd      [5];
      bit                inw       [5];
      int                best;
      longint            best_cost;
      bit                usable;
      mrg_req_t          r;
      frame_cfg_t        c;
      mrg_res_t          list;
      random_request(r, c);
      list = model(r, c);
      @(negedge clk);
      req = r;
      cfg = c;
      req_valid = 1'b1;
      expect_q.push_back(list);
      @(negedge clk);
      req_valid = 1'b0;
      @(negedge clk);
      skip_cfg.ime_lambda = 16'($urandom_range(3, 4352));
      skip_cfg.azb_limit = 24'($urandom_range(1, 3000));
      skip_start = 1'b1;
      @(negedge clk);
      skip_start = 1'b0;
      usable = 0;
      best = 0;
      best_cost = 0;
      for (int k = 0; k < 5; k++) begin
        longint cost;
        satd[k] = 24'($urandom_range(0, 4000));
        inw[k] = $urandom_range(0, 3) != 0;
        cost = satd[k] + ((longint'(skip_cfg.ime_lambda) * ((k >= 3) ? 4 : k + 1)) >> 4);
        if (inw[k] && !list.merge_block[k] && (!usable || cost < best_cost)) begin
          usable = 1;
          best = k;
          best_cost = cost;
        end
        skip_stat_valid = 1'b1;
        skip_stat = '0;
        skip_stat.satd = satd[k];
        skip_stat.in_window = inw[k];
        @(negedge clk);
        skip_stat_valid = 1'b0;
        if ($urandom_range(0, 2) == 0) @(negedge clk);
      end
      while (!skip_seen) @(negedge clk);
      if (skip_res.usable != usable || (usable && (skip_res.best != 3'(best) ||
          skip_res.azb != (satd[best] < skip_cfg.azb_limit)))) begin
        errors++;
        if (errors < 10) begin
          $error("skip check: got usable %0d best %0d azb %0d, expected usable %0d best %0d",
                 skip_res.usable, skip_res.best, skip_res.azb, usable, best);
        end
      end
    end

    $display("merge check: %0d requests (%0d with a blocked entry), %0d skip checks, %0d errors",
             NumRequests + NumSkipChecks, blocked_seen, NumSkipChecks, errors);
    if (blocked_seen == 0) begin
      $error("no list had a blocked entry");
      errors++;
    end
    done_o = 1'b1;
  end

endmodule
