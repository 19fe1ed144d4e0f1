// Bound checker for kt_ctx
module kt_ctx_sva
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready,
    input desc_req_t req,
    input logic rsp_valid,
    input desc_rsp_t rsp,
    input logic [NUM_PORTS-1:0] miss_ready,
    input logic fill_valid,
    input desc_fill_t fill,
    input logic [CTX_ENTRIES-1:0] install,
    input logic [CTX_ENTRIES-1:0] slot_valid,
    input logic [CTX_ENTRIES-1:0][SID_WIDTH-1:0] slot_sid,
    input logic [CTX_ENTRIES-1:0][NUM_WORLDS-1:0] slot_loaded,
    input logic busy,
    input logic replace,
    input logic refuse
);
  // Fetches seen on the walker side, by tag
  logic [DESC_TRACKERS-1:0] in_flight;
  desc_req_t [DESC_TRACKERS-1:0] in_flight_req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      if (rsp_valid) in_flight[rsp.tag] <= 1'b0;
      if (req_valid && req_ready) in_flight[req.tag] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) in_flight_req[req.tag] <= req;
  end

  logic duplicate;
  logic mismatched;

  always_comb begin
    duplicate  = 1'b0;
    mismatched = 1'b0;
    for (int slot = 0; slot < CTX_ENTRIES; slot++) begin
      if (slot_valid[slot] != (|slot_loaded[slot])) mismatched = 1'b1;
    end
    for (int first = 0; first < CTX_ENTRIES; first++) begin
      for (int second = first + 1; second < CTX_ENTRIES; second++) begin
        if (slot_valid[first] && slot_valid[second] && slot_sid[first] == slot_sid[second]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_valid && !fill_valid && miss_ready == '0);

  // Fetch handshake
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  a_one_fetch_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready |-> !in_flight[req.tag]);

  a_rsp_has_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> in_flight[rsp.tag] && in_flight_req[rsp.tag].world == rsp.world &&
      in_flight_req[rsp.tag].sid == rsp.sid);

  // A stale answer goes to the ports but never into the table
  a_stale_not_cached :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid && fill.stale |-> install == '0);

  // Table
  a_unique_sid :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

  a_valid_iff_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) !mismatched);

  a_never_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !busy);

  // Cover points
  c_replace :
  cover property (@(posedge clk) disable iff (!rst_n) replace);

  c_world_refused :
  cover property (@(posedge clk) disable iff (!rst_n) refuse);

  c_stream_not_permitted :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp.stale && !rsp.error && !rsp.data[0][DESC_VALID]);
endmodule
