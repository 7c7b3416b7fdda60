// Rough intra search against a model written from the intra search specification
`timescale 1ns / 1ps

module tb_intra_rough;
  import alr_pkg::*;
  import intra_rough_model_pkg::*;

  localparam int unsigned Budget = 2300;
  localparam int unsigned TimeoutCycles = 5000;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned seed = 1;

  always #1 clk = ~clk;

  // DUT
  logic clear;
  frame_cfg_t cfg;
  logic slot_start;
  token_vec_t tokens;
  logic done;
  logic src_valid;
  src_row_t src_row;
  ctu_info_t info;
  logic rc_valid;
  rc_res_t rc;
  logic res_valid;
  intra_res_t res;

  alr_intra_rough u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .cfg_i         (cfg),
      .slot_start_i  (slot_start),
      .tokens_i      (tokens),
      .done_o        (done),
      .src_s1_valid_i(src_valid),
      .src_s1_i      (src_row),
      .info_s1_i     (info),
      .rc_valid_i    (rc_valid),
      .rc_i          (rc),
      .res_valid_o   (res_valid),
      .res_o         (res)
  );

  // Source broadcast of the S1 CTU
  task automatic broadcast();
    int x0, y0;
    src_row_t row;
    x0 = ctu_x * 32;
    y0 = ctu_y * 32;
    repeat ($urandom_range(4, 1)) @(posedge clk);

    // Each record is built whole, then driven with one nonblocking assignment
    row = '0;
    row.kind = SrcRowAbove;
    for (int i = 0; i < SrcAboveLen; i++) begin
      row.pix[i]   = PixW'(pix_at(x0 - 1 + i, y0 - 1));
      row.avail[i] = (y0 > 0) && (x0 - 1 + i >= 0) && (x0 - 1 + i < PicW);
    end
    src_row   <= row;
    src_valid <= 1'b1;
    @(posedge clk);
    for (int r = 0; r < 32; r++) begin
      row = '0;
      row.kind = SrcRowY;
      row.row = 5'(r);
      for (int i = 0; i < 32; i++) begin
        row.pix[i]   = PixW'(pix_at(x0 + i, y0 + r));
        row.avail[i] = (x0 + i < PicW) && (y0 + r < PicH);
      end
      src_row <= row;
      @(posedge clk);
    end
    for (int r = 0; r < 32; r++) begin
      row = '0;
      row.kind = (r < 16) ? SrcRowCb : SrcRowCr;
      row.row = 5'(r % 16);
      src_row <= row;
      @(posedge clk);
    end
    src_valid <= 1'b0;
  endtask

  // Band-edge CTU for the next slot
  bit edge_next = 1'b0;

  // Checks, PUs of the record in z-order
  task automatic check(string name);
    /* verilator unroll_disable */
    for (int c = 0; c < 3; c++) begin
      checks += 1 + 4 + 16 + 64;
      if (int'(res.cand32[c]) != cand_m[0][0][c]) begin
        $display("%s: cand32[%0d] got %0d expected %0d", name, c, res.cand32[c], cand_m[0][0][c]);
        errors++;
      end
      for (int z = 0; z < 4; z++) begin
        if (int'(res.cand16[z][c]) != cand_m[1][z][c]) begin
          $display("%s: cand16[%0d][%0d] got %0d expected %0d", name, z, c, res.cand16[z][c],
                   cand_m[1][z][c]);
          errors++;
        end
      end
      for (int z = 0; z < 16; z++) begin
        int p;
        p = ((z >> 3) & 1) * 8 + ((z >> 1) & 1) * 4 + ((z >> 2) & 1) * 2 + (z & 1);
        if (int'(res.cand8[z][c]) != cand_m[2][p][c]) begin
          $display("%s: cand8[%0d][%0d] got %0d expected %0d", name, z, c, res.cand8[z][c],
                   cand_m[2][p][c]);
          errors++;
        end
      end
      for (int z = 0; z < 64; z++) begin
        int x4, y4, p;
        x4 = ((z >> 4) & 1) * 4 + ((z >> 2) & 1) * 2 + (z & 1);
        y4 = ((z >> 5) & 1) * 4 + ((z >> 3) & 1) * 2 + ((z >> 1) & 1);
        p  = y4 * 8 + x4;
        if (int'(res.cand4[z][c]) != cand_m[3][p][c]) begin
          if (errors < 40) begin
            $display("%s: cand4[%0d][%0d] got %0d expected %0d", name, z, c, res.cand4[z][c],
                     cand_m[3][p][c]);
          end
          errors++;
        end
      end
    end
    checks += 1 + 4 + 16;
    if (res.split32 !== 1'(split32_m)) begin
      $display("%s: split32 got %0d expected %0d", name, res.split32, split32_m);
      errors++;
    end
    for (int q = 0; q < 4; q++) begin
      if (res.split16[q] !== 1'(split16_m[q])) begin
        $display("%s: split16[%0d] got %0d expected %0d", name, q, res.split16[q], split16_m[q]);
        errors++;
      end
    end
    for (int z = 0; z < 16; z++) begin
      int p;
      p = ((z >> 3) & 1) * 8 + ((z >> 1) & 1) * 4 + ((z >> 2) & 1) * 2 + (z & 1);
      if (res.nxn[z] !== 1'(nxn_m[p])) begin
        $display("%s: nxn[%0d] got %0d expected %0d", name, z, res.nxn[z], nxn_m[p]);
        errors++;
      end
    end
  endtask

  // One S1 slot
  int unsigned max_cycles = 0;
  int unsigned results;

  always @(posedge clk) begin
    if (res_valid) results++;
    checks++;
    if (res_valid !== done) begin
      $error("res_valid and done differ");
      errors++;
    end
  end

  task automatic run_slot(int x, int y, int ime_lambda);
    int unsigned cycles;
    string name;
    name  = $sformatf("ctu(%0d,%0d)", x, y);
    ctu_x = x;
    ctu_y = y;
    cfg <= '0;
    cfg.width <= PicDimW'(PicW);
    cfg.height <= PicDimW'(PicH);
    cfg.bit_depth <= 4'(bit_depth);
    cfg.slice_type <= SliceI;
    info <= '0;
    info.refresh_edge <= edge_next;
    tokens <= '0;
    tokens[1].valid <= 1'b1;
    tokens[1].ctu_x <= CtuColW'(x);
    tokens[1].ctu_y <= CtuRowW'(y);
    results = 0;
    @(posedge clk);
    slot_start <= 1'b1;
    @(posedge clk);
    slot_start <= 1'b0;
    cycles = 1;
    fork
      broadcast();
      begin
        repeat ($urandom_range(7, 0)) @(posedge clk);
        rc <= '0;
        rc.ime_lambda <= 16'(ime_lambda);
        rc_valid <= 1'b1;
        @(posedge clk);
        rc_valid <= 1'b0;
      end
      begin
        while (!done && cycles < TimeoutCycles) begin
          @(posedge clk);
          cycles++;
        end
      end
    join
    checks++;
    if (cycles >= TimeoutCycles) begin
      $display("%s: time-out", name);
      errors++;
      return;
    end
    repeat (2) @(posedge clk);
    checks++;
    if (results != 1) begin
      $display("%s: %0d results", name, results);
      errors++;
    end
    if (cycles > max_cycles) max_cycles = cycles;
    lambda = ime_lambda;
    model_search();
    if (edge_next) model_edge();
    model_decide();
    check(name);
    $display("%s: %0d cycles, split32 %0d split16 %b nxn %h best32 %0d", name, cycles, res.split32,
             res.split16, res.nxn, res.cand32[0]);
  endtask

  // A slot whose S1 token is a bubble: the unit must stay silent
  task automatic run_bubble();
    tokens <= '0;
    results = 0;
    @(posedge clk);
    slot_start <= 1'b1;
    @(posedge clk);
    slot_start <= 1'b0;
    repeat (100) begin
      @(posedge clk);
      checks++;
      if (done) begin
        $display("bubble slot: the unit answered");
        errors++;
      end
    end
  endtask

  // Soft reset part way through a slot: nothing may come out of it afterwards
  task automatic run_cleared(int x, int y, int unsigned clear_at);
    ctu_x = x;
    ctu_y = y;
    tokens <= '0;
    tokens[1].valid <= 1'b1;
    tokens[1].ctu_x <= CtuColW'(x);
    tokens[1].ctu_y <= CtuRowW'(y);
    @(posedge clk);
    slot_start <= 1'b1;
    @(posedge clk);
    slot_start <= 1'b0;
    fork
      broadcast();
      begin
        rc <= '0;
        rc.ime_lambda <= 16'd64;
        rc_valid <= 1'b1;
        @(posedge clk);
        rc_valid <= 1'b0;
      end
      begin
        repeat (clear_at) @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
      end
    join
    results = 0;
    repeat (1000) @(posedge clk);
    checks++;
    if (results != 0) begin
      $display("clear at %0d: a result came after the soft reset", clear_at);
      errors++;
    end
  endtask

  // Stripes along the up-right diagonal, best predicted from above-right
  task automatic fill_diagonal(int max_value);
    for (int y = 0; y < PicH; y++) begin
      for (int x = 0; x < PicW; x++) begin
        pic[y][x] = ((x + y) / 3 % 3) * max_value / 2;
      end
    end
  endtask

  // Pictures: directional stripes, gradients and noise in patches
  task automatic fill_picture(int max_value);
    for (int y = 0; y < PicH; y++) begin
      for (int x = 0; x < PicW; x++) begin
        int v;
        case (((x / 16) + (y / 16) * 3) % 5)
          0: v = ((x * 5 + y * 2) % 40) * max_value / 40;
          1: v = ((x + 3 * y) / 4 % 2) ? max_value * 3 / 4 : max_value / 4;
          2: v = (x * max_value) / PicW;
          3: v = $urandom_range(max_value, 0);
          default: v = ((y * 7) % 32) * max_value / 32;
        endcase
        pic[y][x] = clampi(v + $urandom_range(2, 0), 0, max_value);
      end
    end
  endtask

  // Steps of the run, read from a table of five hex words a step. Each task has one call
  // site, because Verilator inlines every call, and a call per slot copied the model into
  // the C++ once for every slot.
  typedef enum int {
    StepEnd       = 0,
    StepPicture   = 1,
    StepSlot      = 2,
    StepBubble    = 3,
    StepCleared   = 4,
    StepEdgeCount = 5
  } step_kind_e;

  localparam int unsigned StepWords = 5;
  localparam int unsigned MaxSteps = 64;

  logic [15:0] steps[MaxSteps*StepWords];

  // Table from the file, one step a line
  function automatic bit load_steps();
    string path;
    int fd;
    if (!$value$plusargs("steps=%s", path)) path = "dv/unit/intra_rough/steps.hex";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("cannot open the step table %s", path);
      return 0;
    end
    $fclose(fd);
    $readmemh(path, steps);
    return 1;
  endfunction

  initial begin
    bit loaded;
    bit ended;
    // Reset falls just after time zero, so the asynchronous reset of every
    // flop sees an edge even when the simulator starts it from a random value
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clear = 1'b0;
    slot_start = 1'b0;
    tokens = '0;
    cfg = '0;
    info = '0;
    src_valid = 1'b0;
    src_row = '0;
    rc_valid = 1'b0;
    rc = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    ended  = 1'b0;
    loaded = load_steps();
    for (int i = 0; i < MaxSteps && loaded && !ended; i++) begin
      int word[StepWords];
      for (int k = 0; k < StepWords; k++) word[k] = int'(steps[i*StepWords+k]);
      case (word[0])
        StepPicture: begin
          bit_depth = word[3];
          if (word[1] != 0) fill_diagonal(word[2]);
          else fill_picture(word[2]);
        end
        StepSlot: begin
          edge_next = word[4] != 0;
          run_slot(word[1], word[2], word[3]);
        end
        StepBubble: run_bubble();
        StepCleared: run_cleared(word[1], word[2], word[3]);
        StepEdgeCount: begin
          $display("%0d candidates removed in band-edge CTUs", edge_hits);
          checks++;
          if (edge_hits == 0) begin
            $display("no band-edge candidate was removed");
            errors++;
          end
        end
        StepEnd: ended = 1'b1;
        default: begin
          $display("step %0d: unknown kind %0d", i, word[0]);
          errors++;
        end
      endcase
    end
    if (!ended) begin
      $display("the step table has no end");
      errors++;
    end

    $display("Rough intra worst case %0d cycles per CTU (budget %0d)", max_cycles, Budget);
    checks++;
    if (max_cycles > Budget) begin
      $display("budget exceeded");
      errors++;
    end
    $display("%0d checks", checks);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
