// Round-robin write arbiter for the memory write clients. The order of the
// accepted requests is kept twice, once to steer the data beats and once to
// return the responses, which arrive in order because one AXI ID is used.
`include "alr_assert.svh"

module alr_fetch_wr_arb
  import alr_pkg::*;
  import alr_fetch_pkg::*;
#(
    parameter int unsigned NumClients = 3,
    parameter int unsigned MaxWrites  = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic         [NumClients-1:0] req_valid_i,
    output logic         [NumClients-1:0] req_ready_o,
    input  mem_wr_req_t  [NumClients-1:0] req_i,
    input  logic         [NumClients-1:0] beat_valid_i,
    output logic         [NumClients-1:0] beat_ready_o,
    input  mem_wr_beat_t [NumClients-1:0] beat_i,
    output logic         [NumClients-1:0] resp_valid_o,
    output logic         [NumClients-1:0] resp_err_o,

    output logic         wr_req_valid_o,
    input  logic         wr_req_ready_i,
    output axi_req_t     wr_req_o,
    output logic         wr_beat_valid_o,
    input  logic         wr_beat_ready_i,
    output mem_wr_beat_t wr_beat_o,
    input  logic         wr_beat_last_i,
    input  logic         wr_resp_valid_i,
    input  logic         wr_resp_err_i,

    output logic idle_o
);

  localparam int unsigned ClientW = $clog2(NumClients);

  // Round-robin grant, starting after the last winner
  logic [ClientW-1:0] last_q;
  logic [ClientW-1:0] grant;
  logic               any_req;
  logic               accept;

  always_comb begin
    grant   = last_q;
    any_req = 1'b0;
    for (int step = NumClients; step >= 1; step--) begin
      logic [ClientW-1:0] candidate;
      candidate = ClientW'((int'(last_q) + step) % NumClients);
      if (req_valid_i[candidate]) begin
        grant   = ClientW'(candidate);
        any_req = 1'b1;
      end
    end
  end

  assign wr_req_valid_o = any_req;
  always_comb begin
    wr_req_o = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (grant == ClientW'(c)) begin
        wr_req_o.addr = req_i[c].addr;
        wr_req_o.len  = req_i[c].len;
      end
    end
  end
  assign accept = any_req && wr_req_ready_i;

  always_comb begin
    req_ready_o = '0;
    req_ready_o[grant] = accept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (clear_i) begin
      last_q <= '0;
    end else if (accept) begin
      last_q <= grant;
    end
  end

  // Data beats follow the request order
  localparam int unsigned RouteCntW = $clog2(MaxWrites + 1);

  logic                 w_route_valid;
  logic                 w_route_ready;
  logic                 b_route_ready;
  logic [RouteCntW-1:0] w_route_count;
  logic [RouteCntW-1:0] b_route_count;
  logic [  ClientW-1:0] w_route;
  logic                 w_take;

  alr_fifo #(
      .Width(ClientW),
      .Depth(MaxWrites)
  ) u_w_route (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(accept),
      .push_ready_o(w_route_ready),
      .push_data_i (grant),
      .pop_valid_o (w_route_valid),
      .pop_ready_i (w_take && wr_beat_last_i),
      .pop_data_o  (w_route),
      .count_o     (w_route_count)
  );

  always_comb begin
    wr_beat_valid_o = 1'b0;
    wr_beat_o = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (w_route == ClientW'(c)) begin
        wr_beat_valid_o = w_route_valid && beat_valid_i[c];
        wr_beat_o = beat_i[c];
      end
    end
  end
  assign w_take = wr_beat_valid_o && wr_beat_ready_i;

  always_comb begin
    beat_ready_o = '0;
    beat_ready_o[w_route] = w_route_valid && wr_beat_ready_i;
  end

  // Responses in request order
  logic               b_route_valid;
  logic [ClientW-1:0] b_route;

  alr_fifo #(
      .Width(ClientW),
      .Depth(MaxWrites)
  ) u_b_route (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_valid_i(accept),
      .push_ready_o(b_route_ready),
      .push_data_i (grant),
      .pop_valid_o (b_route_valid),
      .pop_ready_i (wr_resp_valid_i),
      .pop_data_o  (b_route),
      .count_o     (b_route_count)
  );

  always_comb begin
    resp_valid_o = '0;
    resp_err_o = '0;
    resp_valid_o[b_route] = wr_resp_valid_i && b_route_valid;
    resp_err_o[b_route] = wr_resp_err_i;
  end

  assign idle_o = !any_req && !w_route_valid && !b_route_valid;

  // The port stage limits outstanding writes to the route depth
  logic unused_counts;
  assign unused_counts = ^{w_route_count, b_route_count};

  `ALR_ASSERT(route_room, accept |-> w_route_ready && b_route_ready)

  `ALR_ASSERT(beat_last_agrees, w_take |-> (wr_beat_o.last == wr_beat_last_i))
  `ALR_ASSERT(resp_has_route, wr_resp_valid_i |-> b_route_valid)
  `ALR_ASSERT(req_len_in_range,
              wr_req_valid_o |-> ({1'b0, wr_req_o.addr[11:4]} + 9'(wr_req_o.len)) < 9'd256)
  `ALR_ASSERT_ONEHOT0(one_grant, req_ready_o)
  `ALR_COVER(cover_all_requesting, &req_valid_i)

endmodule
