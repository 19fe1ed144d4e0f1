// Walker properties: table-port handshakes, read and answer accounting, stale installs
module kt_ptw_sva
  import kt_pkg::*;
  import kt_ptw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ar_valid,
    input logic ar_ready,
    input logic [T_ID_WIDTH-1:0] ar_id,
    input logic [PA_WIDTH-1:0] ar_addr,
    input logic [7:0] ar_len,
    input logic [2:0] ar_size,
    input logic [1:0] ar_burst,
    input logic [3:0] ar_cache,
    input logic [2:0] ar_prot,
    input logic r_valid,
    input logic r_ready,
    input logic [T_ID_WIDTH-1:0] r_id,
    input logic r_last,

    input logic walk_req_valid,
    input logic walk_req_ready,
    input walk_req_t walk_req,
    input logic walk_rsp_valid,
    input logic walk_rsp_ready,
    input walk_rsp_t walk_rsp,
    input logic desc_req_valid,
    input logic desc_req_ready,
    input desc_req_t desc_req,
    input logic desc_rsp_valid,
    input desc_rsp_t desc_rsp,
    input logic fault_valid,
    input logic inv_apply,
    input cmd_op_e inv_op,
    input logic inv_world,
    input logic idle,

    input logic [WALK_SLOTS-1:0] slot_valid,
    input slot_info_t [WALK_SLOTS-1:0] slot_info,
    input logic walk_start,
    input logic [WALK_SLOT_WIDTH-1:0] walk_start_slot,
    input logic [DESC_FETCHES-1:0] fetch_valid,
    input logic s1_install_valid,
    input logic [WALK_SLOT_WIDTH-1:0] s1_install_slot,
    input logic s1_install_world,
    input logic s2_install_valid,
    input logic [WALK_SLOT_WIDTH-1:0] s2_install_slot,
    input logic s2_install_world,
    input logic [WALK_SLOT_WIDTH-1:0] answer_slot,
    input logic walk_join
);

  localparam int IDS = 1 << T_ID_WIDTH;

  // Outputs held low in reset
  assert property (@(posedge clk) !rst_n |->
      !ar_valid && !r_ready && !walk_req_ready && !walk_rsp_valid && !desc_req_ready &&
      !desc_rsp_valid && !fault_valid)
  else $error("kt_ptw: valid or ready output high in reset");

  // Table-port read address
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_ready |=> ar_valid &&
      $stable(
      {ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_cache, ar_prot}
  ))
  else $error("kt_ptw: AR payload changed or valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid |-> (ar_id < T_ID_WIDTH'(WALK_SLOTS) && slot_valid[ar_id[WALK_SLOT_WIDTH-1:0]] &&
                    ar_len == PTE_LEN) ||
      (ar_id >= T_ID_WIDTH'(DESC_ID_BASE) && ar_id < T_ID_WIDTH'(DESC_ID_BASE + DESC_FETCHES) &&
       fetch_valid[ar_id[DESC_FETCH_WIDTH-1:0]] && ar_len == DESC_LEN))
  else $error("kt_ptw: AR with an ID that no live slot owns, or with the wrong length");

  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid |-> (ar_len == PTE_LEN || ar_len == DESC_LEN) && ar_size == TABLE_SIZE &&
      ar_burst == BURST_INCR && ar_cache == TABLE_CACHE && ar_prot[0] && !ar_prot[2])
  else $error("kt_ptw: AR attributes");

  // At most one read per ID, and read data only for an outstanding read. The
  // checks on our own bookkeeping are immediate ones in the clocked block, so
  // they see it before this edge's update.
  logic [IDS-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else begin
      if (r_valid && r_ready) begin
        assert (outstanding[r_id])
        else $error("kt_ptw: read data for an ID with no read outstanding");
        if (r_last) outstanding[r_id] <= 1'b0;
      end
      if (ar_valid && ar_ready) begin
        assert (!outstanding[ar_id])
        else $error("kt_ptw: second read outstanding on one ID");
        outstanding[ar_id] <= 1'b1;
      end
    end
  end

  // Walk answer held stable; only stale may rise while the L2 is not ready
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_rsp_valid && !walk_rsp_ready |=> walk_rsp_valid &&
      $stable(
      {walk_rsp.port_mask, walk_rsp.tags, walk_rsp.entry, walk_rsp.fault}
  ) && (walk_rsp.stale || !$past(
      walk_rsp.stale
  )))
  else $error("kt_ptw: walk answer changed before ready");

  // Exactly one answer per accepted requester
  logic [NUM_PORTS-1:0][PEND_TAGS-1:0] owed;
  logic [NUM_PORTS-1:0][PEND_TAGS-1:0] owed_next;
  logic answer_unowed;
  logic request_owed;

  always_comb begin
    owed_next = owed;
    answer_unowed = 1'b0;
    request_owed = 1'b0;
    if (walk_rsp_valid && walk_rsp_ready) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (walk_rsp.port_mask[port]) begin
          if (!owed[port][walk_rsp.tags[port]]) answer_unowed = 1'b1;
          owed_next[port][walk_rsp.tags[port]] = 1'b0;
        end
      end
    end
    if (walk_req_valid && walk_req_ready) begin
      if (owed_next[walk_req.port][walk_req.req.tag]) request_owed = 1'b1;
      owed_next[walk_req.port][walk_req.req.tag] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) owed <= '0;
    else begin
      owed <= owed_next;
      if (walk_rsp_valid && walk_rsp_ready) begin
        assert (walk_rsp.port_mask != '0 && !answer_unowed)
        else $error("kt_ptw: walk answer for a requester that is not waiting");
      end
      assert (!request_owed)
      else $error("kt_ptw: request accepted for a port and tag still waiting");
    end
  end

  // Descriptor answers: one per fetch, by tag, stale when an apply of the
  // world came in any cycle from the accept to the answer
  logic [DESC_TRACKERS-1:0] desc_owed;
  logic [DESC_TRACKERS-1:0] desc_world;
  logic [DESC_TRACKERS-1:0] desc_stale;

  always_ff @(posedge clk) begin
    if (!rst_n) desc_owed <= '0;
    else begin
      for (int tag = 0; tag < DESC_TRACKERS; tag++) begin
        if (inv_covers_world(inv_apply, inv_op, inv_world, desc_world[tag])) begin
          desc_stale[tag] <= 1'b1;
        end
      end
      if (desc_rsp_valid) begin
        assert (desc_owed[desc_rsp.tag] && desc_world[desc_rsp.tag] == desc_rsp.world)
        else $error("kt_ptw: descriptor answer with no fetch of its tag");
        assert (desc_rsp.stale == (desc_stale[desc_rsp.tag] || inv_covers_world(
            inv_apply, inv_op, inv_world, desc_rsp.world
        )))
        else $error("kt_ptw: descriptor answer stale mark wrong");
        desc_owed[desc_rsp.tag] <= 1'b0;
      end
      if (desc_req_valid && desc_req_ready) begin
        assert (!desc_owed[desc_req.tag] || (desc_rsp_valid && desc_rsp.tag == desc_req.tag))
        else $error("kt_ptw: second fetch on one tag");
        desc_owed[desc_req.tag]  <= 1'b1;
        desc_world[desc_req.tag] <= desc_req.world;
        desc_stale[desc_req.tag] <= inv_covers_world(inv_apply, inv_op, inv_world, desc_req.world);
      end
    end
  end

  // No install of a stale walk's result. Our own record of staleness starts
  // in the accept cycle of the walk.
  logic [WALK_SLOTS-1:0] stale_seen;

  logic s1_install_live;
  logic s2_install_live;

  assign s1_install_live = s1_install_valid && !inv_covers_world(
      inv_apply, inv_op, inv_world, s1_install_world
  );
  assign s2_install_live = s2_install_valid && !inv_covers_world(
      inv_apply, inv_op, inv_world, s2_install_world
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_seen <= '0;
    end else begin
      for (int slot = 0; slot < WALK_SLOTS; slot++) begin
        if (slot_valid[slot] && inv_covers_world(
                inv_apply, inv_op, inv_world, slot_info[slot].ctx.world
            )) begin
          stale_seen[slot] <= 1'b1;
        end
      end
      if (walk_start) begin
        stale_seen[walk_start_slot] <= walk_req.req.stale ||
            inv_covers_world(inv_apply, inv_op, inv_world, walk_req.req.ctx.world);
      end
      if (s1_install_live) begin
        assert (slot_valid[s1_install_slot] && !stale_seen[s1_install_slot])
        else $error("kt_ptw: stage-1 pointer install from a stale walk");
      end
      if (s2_install_live) begin
        assert (slot_valid[s2_install_slot] && !stale_seen[s2_install_slot])
        else $error("kt_ptw: stage-2 leaf install from a stale walk");
      end
    end
  end

  // A walk answer is stale when its request was stale or an apply of its world
  // came in any cycle from its accept on
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_rsp_valid && walk_rsp_ready && stale_seen[answer_slot] |-> walk_rsp.stale)
  else $error("kt_ptw: walk answer not marked stale");
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> slot_valid == '0 && fetch_valid == '0)
  else $error("kt_ptw: idle with a walk in flight");

  // Cover points
  logic walk_answer;
  logic [WALK_SLOTS-1:0][4:0] walk_reads;

  assign walk_answer = walk_rsp_valid && walk_rsp_ready;

  // Table reads per walk, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) walk_reads <= '0;
    else begin
      if (ar_valid && ar_ready && ar_id < T_ID_WIDTH'(WALK_SLOTS) &&
          walk_reads[ar_id[WALK_SLOT_WIDTH-1:0]] != '1) begin
        walk_reads[ar_id[WALK_SLOT_WIDTH-1:0]] <= walk_reads[ar_id[WALK_SLOT_WIDTH-1:0]] + 1'b1;
      end
      if (walk_start) walk_reads[walk_start_slot] <= '0;
    end
  end

  c_all_slots_walking :
  cover property (@(posedge clk) disable iff (!rst_n) &slot_valid);

  c_walk_attach :
  cover property (@(posedge clk) disable iff (!rst_n) walk_join);

  c_speculative_fault_silent :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_answer && walk_rsp.fault.cause != FAULT_NONE && slot_info[answer_slot].speculative);

  c_stale_leaf_answered :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_answer && walk_rsp.stale && walk_rsp.fault.cause == FAULT_NONE);

  c_cold_nested_walk :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_answer && walk_rsp.fault.cause == FAULT_NONE && walk_reads[answer_slot] == 5'd15);
endmodule
