// Window ownership of a search ring: no slot of an unreleased window is rewritten
module alr_fetch_ring_sva
  import alr_fetch_pkg::*;
#(
    parameter int unsigned Slots     = RingASlots,
    parameter int unsigned SlotBanks = RingASlotBanks
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               clear_i,
    input logic                               alloc_valid_i,
    input logic      [             SlotW-1:0] alloc_base_i,
    input logic      [             SlotW-1:0] alloc_count_i,
    input logic      [             SlotW-1:0] wr_ptr_o,
    input logic      [             SlotW-1:0] used_q,
    input win_desc_t [        MaxWindows-1:0] desc_q,
    input logic      [$clog2(MaxWindows)-1:0] head_q,
    input logic      [  $clog2(MaxWindows):0] count_q,
    input logic                               release_i,
    input logic      [         SlotBanks-1:0] q_pop,
    input ring_wr_t  [         SlotBanks-1:0] q_head
);

  localparam int unsigned DescW = $clog2(MaxWindows);

  // Distance from one slot to another going forward around the ring
  function automatic logic [SlotW-1:0] ahead(input logic [SlotW-1:0] from,
                                             input logic [SlotW-1:0] to);
    logic [SlotW:0] sum;
    sum = (SlotW + 1)'(to) + (SlotW + 1)'(Slots) - (SlotW + 1)'(from);
    return (sum >= (SlotW + 1)'(Slots)) ? SlotW'(sum - (SlotW + 1)'(Slots)) : SlotW'(sum);
  endfunction

  function automatic logic [SlotW-1:0] wrap(input logic [SlotW:0] value);
    return (value >= (SlotW + 1)'(Slots)) ? SlotW'(value - (SlotW + 1)'(Slots)) : SlotW'(value);
  endfunction

  function automatic logic in_run(input logic [SlotW-1:0] slot, input logic [SlotW-1:0] first,
                                  input logic [SlotW-1:0] stop);
    return ahead(first, slot) < ahead(first, stop);
  endfunction

  // Live windows as the ring's ports announce them, oldest at the head. A
  // window spans from its base to the write pointer after its allocation.
  logic [MaxWindows-1:0][SlotW-1:0] base_q;
  logic [MaxWindows-1:0][SlotW-1:0] stop_q;
  logic [     DescW-1:0]            mirror_head_q;
  logic [       DescW:0]            mirror_count_q;
  logic [     SlotW-1:0]            alloc_stop;
  logic [     SlotW-1:0]            fill_start_q;
  logic                             do_release;

  assign do_release = release_i && (mirror_count_q != '0);
  assign alloc_stop = wrap((SlotW + 1)'(wr_ptr_o) + (SlotW + 1)'(alloc_count_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      stop_q <= '0;
      fill_start_q <= '0;
      mirror_head_q <= '0;
      mirror_count_q <= '0;
    end else if (clear_i) begin
      mirror_head_q  <= '0;
      mirror_count_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        base_q[DescW'(mirror_head_q+mirror_count_q[DescW-1:0])] <= alloc_base_i;
        stop_q[DescW'(mirror_head_q+mirror_count_q[DescW-1:0])] <= alloc_stop;
        fill_start_q <= wr_ptr_o;
      end
      if (do_release) begin
        mirror_head_q <= DescW'(mirror_head_q + 1'b1);
      end
      mirror_count_q <= mirror_count_q + (DescW + 1)'(alloc_valid_i) - (DescW + 1)'(do_release);
    end
  end

  // Slots that live windows hold, apart from the newest window's fill run
  logic [Slots-1:0] owned_q;
  logic [Slots-1:0] fill_mask_q;
  logic [Slots-1:0] alloc_mask;
  logic [Slots-1:0] release_mask;
  logic [SlotW-1:0] head_base;
  logic [SlotW-1:0] head_stop;

  assign head_base = base_q[mirror_head_q];
  assign head_stop = (mirror_count_q > (DescW + 1)'(1)) ? base_q[DescW'(mirror_head_q+1'b1)] :
                     alloc_valid_i ? alloc_base_i : stop_q[mirror_head_q];

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      alloc_mask[s]   = in_run(SlotW'(s), wr_ptr_o, alloc_stop);
      release_mask[s] = in_run(SlotW'(s), head_base, head_stop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q     <= '0;
      fill_mask_q <= '0;
    end else if (clear_i) begin
      owned_q     <= '0;
      fill_mask_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        owned_q     <= (owned_q | fill_mask_q) & ~(do_release ? release_mask : '0);
        fill_mask_q <= alloc_mask;
      end else if (do_release) begin
        owned_q <= owned_q & ~release_mask;
        if (mirror_count_q == (DescW + 1)'(1)) begin
          fill_mask_q <= '0;
        end
      end
    end
  end

  function automatic logic has_slot(input logic [Slots-1:0] mask, input logic [SlotW-1:0] slot);
    logic found;
    found = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      found |= mask[s] && (slot == SlotW'(s));
    end
    return found;
  endfunction

  logic [SlotBanks-1:0] bank_safe;

  always_comb begin
    for (int sb = 0; sb < SlotBanks; sb++) begin
      bank_safe[sb] = !q_pop[sb] ||
          (has_slot(fill_mask_q, q_head[sb].slot) && !has_slot(owned_q, q_head[sb].slot));
    end
  end

  // The held slots are exactly the run from the oldest base to the write
  // pointer, and the ring's own count of used slots agrees
  logic [Slots-1:0] held_mask;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      held_mask[s] = (mirror_count_q != '0) && in_run(SlotW'(s), head_base, wr_ptr_o);
    end
  end

  logic [Slots-1:0] fill_run;
  logic [DescW-1:0] newest;

  assign newest = DescW'(mirror_head_q + mirror_count_q[DescW-1:0] - 1'b1);

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      fill_run[s] = (mirror_count_q != '0) && in_run(SlotW'(s), fill_start_q, wr_ptr_o);
    end
  end

  ring_fill_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (fill_mask_q == fill_run) && ((owned_q & fill_mask_q) == '0) &&
                   ((mirror_count_q == '0) ||
                    (ahead(
      base_q[newest], fill_start_q
  ) <= ahead(
      base_q[newest], wr_ptr_o
  ))));

  ring_held_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (owned_q | fill_mask_q) == held_mask);

  ring_used_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   used_q == ((mirror_count_q == '0) ? '0 : ahead(
      head_base, wr_ptr_o
  )));

  ring_pointer_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (wr_ptr_o < SlotW'(Slots)) && (used_q < SlotW'(Slots)));

  // The mirror agrees with the ring's own descriptors, and live windows form
  // one chain from the oldest base to the write pointer
  logic                             chain_ok;
  logic [MaxWindows-1:0][SlotW-1:0] desc_bases;

  always_comb begin
    for (int k = 0; k < MaxWindows; k++) begin
      desc_bases[k] = desc_q[k].base;
    end
  end

  always_comb begin
    chain_ok = 1'b1;
    for (int k = 0; k < MaxWindows; k++) begin
      logic [DescW-1:0] index;
      logic [DescW-1:0] next;
      index = DescW'(mirror_head_q + DescW'(k));
      next  = DescW'(index + 1'b1);
      if ((DescW + 1)'(k) < mirror_count_q) begin
        chain_ok &= (base_q[index] < SlotW'(Slots)) && (stop_q[index] < SlotW'(Slots));
        chain_ok &= ahead(head_base, base_q[index]) <= ahead(head_base, stop_q[index]);
        if ((DescW + 1)'(k) == mirror_count_q - 1'b1) begin
          chain_ok &= (stop_q[index] == wr_ptr_o);
        end else begin
          chain_ok &= ahead(head_base, base_q[next]) <= ahead(head_base, stop_q[index]);
          chain_ok &= ahead(head_base, base_q[index]) <= ahead(head_base, base_q[next]);
          chain_ok &= ahead(head_base, stop_q[index]) <= ahead(head_base, stop_q[next]);
        end
      end
    end
  end

  ring_mirror :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (mirror_head_q == head_q) && (mirror_count_q == count_q) &&
                   (count_q <= (DescW + 1)'(MaxWindows)) &&
                   (base_q == desc_bases));

  ring_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_ok);

  ring_no_evict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &bank_safe);

  ring_alloc_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !alloc_valid_i || ((alloc_mask & (owned_q | fill_mask_q)) == '0));

  ring_reuse_cover :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  alloc_valid_i && (mirror_count_q >= 2) && (alloc_base_i != wr_ptr_o));

endmodule

bind alr_fetch_ring alr_fetch_ring_sva #(
    .Slots    (Slots),
    .SlotBanks(SlotBanks)
) u_ring_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .alloc_valid_i(alloc_valid_i),
    .alloc_base_i (alloc_base_i),
    .alloc_count_i(alloc_count_i),
    .wr_ptr_o     (wr_ptr_o),
    .used_q       (used_q),
    .desc_q       (desc_q),
    .head_q       (head_q),
    .count_q      (count_q),
    .release_i    (release_i),
    .q_pop        (q_pop),
    .q_head       (q_head)
);
