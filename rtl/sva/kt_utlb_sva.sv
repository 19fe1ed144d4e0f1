// Bound checker for kt_utlb
module kt_utlb_sva
  import kt_pkg::*;
  import kt_utlb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Client side
    input logic c_ar_valid,
    input logic c_ar_ready,
    input addr_req_t c_ar,
    input logic c_aw_valid,
    input logic c_aw_ready,
    input addr_req_t c_aw,
    input logic c_w_valid,
    input logic c_w_ready,
    input logic [DATA_WIDTH-1:0] c_w_data,
    input logic c_w_last,
    input logic c_r_valid,
    input logic c_r_ready,
    input logic [ID_WIDTH-1:0] c_r_id,
    input logic [DATA_WIDTH-1:0] c_r_data,
    input logic [1:0] c_r_resp,
    input logic c_r_last,
    input logic c_b_valid,
    input logic c_b_ready,
    input logic [ID_WIDTH-1:0] c_b_id,
    input logic [1:0] c_b_resp,

    // Downstream side
    input logic d_ar_valid,
    input logic d_ar_ready,
    input addr_req_t d_ar,
    input logic d_aw_valid,
    input logic d_aw_ready,
    input addr_req_t d_aw,
    input logic d_w_valid,
    input logic d_w_ready,
    input logic [DATA_WIDTH-1:0] d_w_data,
    input logic d_w_last,
    input logic d_r_valid,
    input logic d_r_ready,
    input logic [ID_WIDTH-1:0] d_r_id,
    input logic [DATA_WIDTH-1:0] d_r_data,
    input logic d_r_last,
    input logic d_b_valid,
    input logic d_b_ready,
    input logic [ID_WIDTH-1:0] d_b_id,

    // Unit interfaces
    input logic l2_req_valid,
    input logic l2_req_ready,
    input l2_req_t l2_req,
    input logic l2_fill_valid,
    input logic [PEND_TAG_WIDTH-1:0] l2_fill_tag,
    input logic miss_valid,
    input logic miss_ready,
    input logic [SID_WIDTH-1:0] miss_sid,
    input logic miss_world,
    input logic fault_valid,
    input logic inv_epoch,
    input logic [1:0] inv_pending,
    input logic idle,

    // Entry array
    input logic [UTLB_ENTRIES-1:0] entry_valid,
    input entry_t entries[UTLB_ENTRIES],

    // Search port of the entries
    input logic inv_apply,
    input inv_cmd_t inv_cmd,
    input logic install_valid,
    input entry_t install_entry,
    input logic [VPN_WIDTH-1:0] probe_vpn,
    input ctx_t probe_ctx,
    input logic probe_ready,
    input logic probe_hit,
    input logic [UTLB_ENTRIES-1:0] inv_clear,
    input logic [UTLB_ENTRIES-1:0] overlap,
    input logic prefetch_waiting,

    // Slots
    input logic [PEND_TAGS-1:0] slot_valid,
    input logic [PEND_TAGS-1:0] slot_requested,
    input logic [PEND_TAGS-1:0] slot_stale,
    input logic [PEND_TAGS-1:0] slot_prefetch,

    // Issue decisions of both directions
    input logic ar_queue_issue,
    input logic [QUEUE_DEPTH-1:0] ar_issue_select,
    input logic [QUEUE_DEPTH-1:0] ar_blocked,
    input logic ar_direct,
    input logic [NUM_IDS-1:0] ar_id_busy,
    input logic [ID_WIDTH-1:0] ar_s1_id,
    input logic ar_push,
    input logic [QUEUE_INDEX_WIDTH:0] ar_free,
    input logic aw_queue_issue,
    input logic [QUEUE_DEPTH-1:0] aw_issue_select,
    input logic [QUEUE_DEPTH-1:0] aw_blocked,
    input logic aw_direct,
    input logic [NUM_IDS-1:0] aw_id_busy,
    input logic [ID_WIDTH-1:0] aw_s1_id,
    input logic aw_push,
    input logic [QUEUE_INDEX_WIDTH:0] aw_free,
    input logic [NUM_IDS-1:0] ar_id_quiet,
    input logic [NUM_IDS-1:0] aw_id_quiet,
    input logic r_error_start,
    input logic [ID_WIDTH-1:0] r_error_id,
    input logic b_error_take,
    input logic [ID_WIDTH-1:0] b_error_id,

    // W buffer
    input logic [BEAT_POS_WIDTH-1:0] w_write_pos,
    input logic [BEAT_POS_WIDTH-1:0] w_head,
    input logic w_consume,
    input logic [BEAT_POS_WIDTH-1:0] w_read_pos,

    // Cover point sources
    input logic [VPN_WIDTH-1:0] ar_vpn,
    input logic [VPN_WIDTH-1:0] aw_vpn,
    input logic [UTLB_ENTRIES-1:0] entry_written,
    input logic [UTLB_ENTRIES-1:0] ar_hits,
    input logic ar_touch,
    input logic [UTLB_ENTRIES-1:0] aw_hits,
    input logic aw_touch,
    input logic [UTLB_ENTRIES-1:0] install_onehot,
    input logic fill_prefetch,
    input logic [PEND_TAGS-1:0] slot_demand,
    input logic ar_filled,
    input logic aw_filled,
    input logic ar_s1_valid,
    input logic ar_hit_ready,
    input logic [QUEUE_DEPTH-1:0] ar_queue_valid,
    input pend_state_e ar_queue_state[QUEUE_DEPTH],
    input addr_req_t ar_queue_req[QUEUE_DEPTH],
    input logic aw_s1_valid,
    input logic aw_hit_ready,
    input logic [QUEUE_DEPTH-1:0] aw_queue_valid,
    input pend_state_e aw_queue_state[QUEUE_DEPTH],
    input logic aw_fits,
    input logic r_error_valid,
    input logic r_error_busy,
    input logic [NUM_IDS-1:0] r_open_bursts,

    // Pending queues, read first
    input logic [1:0][QUEUE_DEPTH-1:0] q_valid,
    input logic [1:0][QUEUE_DEPTH-1:0] q_push,
    input logic [1:0][ID_WIDTH-1:0] q_push_id,
    input logic [1:0][QUEUE_INDEX_WIDTH:0] q_free,
    input logic [1:0] q_issue_take,
    input logic [1:0] q_error_done,
    input logic [1:0][QUEUE_INDEX_WIDTH-1:0] q_error_done_index,
    input logic [1:0][QUEUE_DEPTH-1:0] q_issue_select,
    input logic [1:0][QUEUE_DEPTH-1:0] q_sink_select,
    input logic [1:0][QUEUE_DEPTH-1:0] q_error_select,
    input logic [1:0][QUEUE_DEPTH-1:0] q_record_select,
    input logic [1:0][QUEUE_DEPTH-1:0] q_retry_select,
    input logic [1:0][QUEUE_DEPTH-1:0] q_ask_select
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Failures are counted so that a testbench can report them per test
  int unsigned failures;

  function automatic void failed(string name);
    failures++;
    $error("kt_utlb_sva: %s failed", name);
  endfunction

  // Handshake stability, client inputs
  a_client_ar_stable :
  assert property (c_ar_valid && !c_ar_ready |=> c_ar_valid && $stable(c_ar))
  else failed("a_client_ar_stable");
  a_client_aw_stable :
  assert property (c_aw_valid && !c_aw_ready |=> c_aw_valid && $stable(c_aw))
  else failed("a_client_aw_stable");
  a_client_w_stable :
  assert property (c_w_valid && !c_w_ready |=> c_w_valid && $stable(c_w_data) && $stable(c_w_last))
  else failed("a_client_w_stable");

  // Handshake stability, client outputs
  a_client_r_stable :
  assert property (c_r_valid && !c_r_ready |=> c_r_valid && $stable(
      {c_r_id, c_r_data, c_r_resp, c_r_last}
  ))
  else failed("a_client_r_stable");
  a_client_b_stable :
  assert property (c_b_valid && !c_b_ready |=> c_b_valid && $stable({c_b_id, c_b_resp}))
  else failed("a_client_b_stable");

  // Handshake stability, downstream outputs
  a_down_ar_stable :
  assert property (d_ar_valid && !d_ar_ready |=> d_ar_valid && $stable(d_ar))
  else failed("a_down_ar_stable");
  a_down_aw_stable :
  assert property (d_aw_valid && !d_aw_ready |=> d_aw_valid && $stable(d_aw))
  else failed("a_down_aw_stable");
  a_down_w_stable :
  assert property (d_w_valid && !d_w_ready |=> d_w_valid && $stable(d_w_data) && $stable(d_w_last))
  else failed("a_down_w_stable");

  // Handshake stability, downstream inputs
  a_down_r_stable :
  assert property (d_r_valid && !d_r_ready |=> d_r_valid && $stable({d_r_id, d_r_data, d_r_last}))
  else failed("a_down_r_stable");
  a_down_b_stable :
  assert property (d_b_valid && !d_b_ready |=> d_b_valid && $stable(d_b_id))
  else failed("a_down_b_stable");

  // Unit interfaces. A waiting L2 request may only take the stale mark.
  l2_req_t l2_req_held;
  always_comb begin
    l2_req_held = l2_req;
    l2_req_held.stale = 1'b0;
  end
  a_l2_req_stable :
  assert property (l2_req_valid && !l2_req_ready |=> l2_req_valid && $stable(
      l2_req_held
  ) && !$fell(
      l2_req.stale
  ))
  else failed("a_l2_req_stable");
  a_miss_stable :
  assert property (miss_valid && !miss_ready |=> miss_valid && $stable({miss_sid, miss_world}))
  else failed("a_miss_stable");

  // Every VALID and READY output is low in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !(c_ar_ready || c_aw_ready ||
      c_w_ready || c_r_valid || c_b_valid || d_ar_valid || d_aw_valid || d_w_valid ||
      d_r_ready || d_b_ready || l2_req_valid || miss_valid || fault_valid))
  else failed("a_reset_quiet");

  // An idle port drives nothing
  a_idle_quiet :
  assert property (idle |-> !(d_ar_valid || d_aw_valid || d_w_valid || c_r_valid || c_b_valid ||
      l2_req_valid || miss_valid || fault_valid) && inv_pending == 2'b00)
  else failed("a_idle_quiet");

  // Pending slots: one fill per requested slot, a tag never reused before its fill
  a_fill_for_request :
  assert property (l2_fill_valid |-> slot_valid[l2_fill_tag] && slot_requested[l2_fill_tag])
  else failed("a_fill_for_request");
  a_request_for_slot :
  assert property (l2_req_valid |-> slot_valid[l2_req.tag])
  else failed("a_request_for_slot");
  a_request_stale :
  assert property (l2_req_valid |-> l2_req.stale == slot_stale[l2_req.tag])
  else failed("a_request_stale");

  // Unsent slots reach the L2 request register within a bounded number of loads. A demand
  // slot is passed over once by each other demand slot and by the prefetches that fall due
  // meanwhile. A prefetch waits through at most PREFETCH_WAIT_LIMIT demand loads for each
  // other prefetch slot served ahead of it.
  localparam int PREFETCH_LOAD_LIMIT = PEND_TAGS * (PREFETCH_WAIT_LIMIT + 1);
  localparam int DEMAND_LOAD_LIMIT =
      ((PEND_TAGS + 1) * (PREFETCH_WAIT_LIMIT + 1)) / PREFETCH_WAIT_LIMIT;
  localparam int LOAD_COUNT_WIDTH = $clog2(PREFETCH_LOAD_LIMIT + 1);

  logic request_load;
  logic [PEND_TAGS-1:0] unsent;
  logic [PEND_TAGS-1:0] slot_prefetch_q;
  logic [PEND_TAGS-1:0][LOAD_COUNT_WIDTH-1:0] loads_waited;

  assign request_load = !l2_req_valid || l2_req_ready;
  assign unsent = slot_valid & ~slot_requested;

  always_ff @(posedge clk) begin
    slot_prefetch_q <= slot_prefetch;
    for (int s = 0; s < PEND_TAGS; s++) begin
      if (!rst_n || !unsent[s] || slot_prefetch[s] != slot_prefetch_q[s]) begin
        loads_waited[s] <= '0;
      end else if (request_load && loads_waited[s] != '1) begin
        loads_waited[s] <= loads_waited[s] + 1'b1;
      end
    end
  end

  for (genvar s = 0; s < PEND_TAGS; s++) begin : g_slot_wait
    a_unsent_wait :
    assert property (unsent[s] && request_load |-> int'(loads_waited[s]) <
        (slot_prefetch[s] ? PREFETCH_LOAD_LIMIT : DEMAND_LOAD_LIMIT))
    else failed("a_unsent_wait");
  end

  // Queues take a request only with room
  a_ar_push_room :
  assert property (ar_push |-> ar_free != '0)
  else failed("a_ar_push_room");
  a_aw_push_room :
  assert property (aw_push |-> aw_free != '0)
  else failed("a_aw_push_room");

  // Per-ID order: nothing issues past an older request of its ID
  a_ar_queue_order :
  assert property (ar_queue_issue |-> (ar_issue_select & ar_blocked) == '0)
  else failed("a_ar_queue_order");
  a_aw_queue_order :
  assert property (aw_queue_issue |-> (aw_issue_select & aw_blocked) == '0)
  else failed("a_aw_queue_order");
  a_ar_direct_order :
  assert property (ar_direct |-> !ar_id_busy[ar_s1_id])
  else failed("a_ar_direct_order");
  a_aw_direct_order :
  assert property (aw_direct |-> !aw_id_busy[aw_s1_id])
  else failed("a_aw_direct_order");
  a_ar_queue_onehot :
  assert property ($onehot0(ar_issue_select))
  else failed("a_ar_queue_onehot");
  a_aw_queue_onehot :
  assert property ($onehot0(aw_issue_select))
  else failed("a_aw_queue_onehot");

  // An error response waits until its ID has nothing older outstanding downstream
  a_read_error_quiet :
  assert property (r_error_start |-> ar_id_quiet[r_error_id])
  else failed("a_read_error_quiet");
  a_write_error_quiet :
  assert property (b_error_take |-> aw_id_quiet[b_error_id])
  else failed("a_write_error_quiet");

  // W buffer window and reads of received beats only
  a_wbuf_window :
  assert property ((w_write_pos - w_head) <= BEAT_POS_WIDTH'(WBUF_BEATS))
  else failed("a_wbuf_window");
  a_wbuf_received :
  assert property (w_consume |-> (w_read_pos - w_head) < (w_write_pos - w_head))
  else failed("a_wbuf_received");

  // No two valid entries can answer one lookup
  function automatic logic entries_overlap(logic [UTLB_ENTRIES-1:0] valid,
                                           entry_t table_entries[UTLB_ENTRIES]);
    entries_overlap = 1'b0;
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      for (int j = i + 1; j < UTLB_ENTRIES; j++) begin
        if (valid[i] && valid[j] && ctx_overlap(
                table_entries[i].ctx,
                table_entries[i].is_global,
                table_entries[j].ctx,
                table_entries[j].is_global
            ) && (((table_entries[i].vpn ^ table_entries[j].vpn) & page_mask(
                table_entries[i].size
            ) & page_mask(
                table_entries[j].size
            )) == '0)) begin
          entries_overlap = 1'b1;
        end
      end
    end
  endfunction

  a_no_overlap :
  assert property (!entries_overlap(entry_valid, entries))
  else failed("a_no_overlap");

  // The shared search port against three separate searches of every entry, written the
  // way the invalidation scopes, the install overlap and the probe are defined
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic scope_covers(inv_cmd_t cmd, entry_t entry);
    logic world_eq;
    logic vmid_eq;
    logic asid_eq;
    logic s1_page;
    world_eq = entry.ctx.world == cmd.world;
    vmid_eq  = world_eq && entry.ctx.vmid == cmd.vmid;
    asid_eq  = entry.ctx.asid == cmd.asid || entry.is_global;
    s1_page  = page_match(entry.vpn, cmd.vpn, entry.s1_size);
    case (cmd.op)
      CMD_INV_S1_ADDR: scope_covers = vmid_eq && asid_eq && s1_page;
      CMD_INV_S1_ADDR_VMID: scope_covers = vmid_eq && s1_page;
      CMD_INV_S2_ADDR, CMD_INV_VMID: scope_covers = vmid_eq;
      CMD_INV_ASID: scope_covers = vmid_eq && asid_eq;
      CMD_INV_WORLD: scope_covers = world_eq;
      CMD_INV_ALL: scope_covers = 1'b1;
      default: scope_covers = 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic clearing_apply;
  logic [UTLB_ENTRIES-1:0] expected_clear;
  logic [UTLB_ENTRIES-1:0] expected_overlap;
  logic [UTLB_ENTRIES-1:0] expected_probe;

  assign clearing_apply = inv_apply && inv_cmd.op != CMD_NONE && inv_cmd.op != CMD_SYNC;

  always_comb begin
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      expected_clear[i] = entry_valid[i] && scope_covers(inv_cmd, entries[i]);
      expected_overlap[i] = entry_valid[i] && ctx_overlap(
          entries[i].ctx, entries[i].is_global, install_entry.ctx, install_entry.is_global) &&
          (((entries[i].vpn ^ install_entry.vpn) & page_mask(entries[i].size) &
            page_mask(install_entry.size)) == '0);
      expected_probe[i] = entry_valid[i] && page_match(entries[i].vpn, probe_vpn, entries[i].size)
          && ctx_hit(entries[i].ctx, entries[i].is_global, probe_ctx);
    end
  end

  a_search_clear :
  assert property (inv_clear == (inv_apply ? expected_clear : '0))
  else failed("a_search_clear");
  a_search_overlap :
  assert property (install_valid && !clearing_apply |-> overlap == expected_overlap)
  else failed("a_search_overlap");
  a_search_no_install_in_apply :
  assert property (clearing_apply |-> overlap == '0 && install_onehot == '0)
  else failed("a_search_no_install_in_apply");
  a_search_probe :
  assert property (probe_ready |-> probe_hit == (expected_probe != '0))
  else failed("a_search_probe");

  c_install_dropped_in_apply :
  cover property (install_valid && clearing_apply);
  c_prefetch_waits_for_search :
  cover property (prefetch_waiting);

  // kt_inv moves the epoch only onto an epoch with nothing outstanding
  a_epoch_to_one :
  assert property ($rose(inv_epoch) |-> !$past(inv_pending[1]))
  else failed("a_epoch_to_one");
  a_epoch_to_zero :
  assert property ($fell(inv_epoch) |-> !$past(inv_pending[0]))
  else failed("a_epoch_to_zero");

  // Cover points

  // Lookup against an entry written in the same cycle
  function automatic logic [UTLB_ENTRIES-1:0] page_hits(logic [UTLB_ENTRIES-1:0] valid,
                                                        entry_t table_entries[UTLB_ENTRIES],
                                                        logic [VPN_WIDTH-1:0] vpn);
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      page_hits[i] = valid[i] && page_match(table_entries[i].vpn, vpn, table_entries[i].size);
    end
  endfunction

  logic [UTLB_ENTRIES-1:0] ar_pages;
  logic [UTLB_ENTRIES-1:0] aw_pages;

  assign ar_pages = page_hits(entry_valid, entries, ar_vpn);
  assign aw_pages = page_hits(entry_valid, entries, aw_vpn);

  c_masked_match :
  cover property ((c_ar_valid && c_ar_ready && (entry_written & ar_pages) != '0) ||
                  (c_aw_valid && c_aw_ready && (entry_written & aw_pages) != '0));

  c_join_in_fill_cycle :
  cover property (ar_filled || aw_filled);

  // Order against older requests still in translation
  function automatic logic [QUEUE_DEPTH-1:0] translating(logic [QUEUE_DEPTH-1:0] valid,
                                                         pend_state_e state[QUEUE_DEPTH]);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      translating[i] = valid[i] && (state[i] == STATE_WAIT_DESC || state[i] == STATE_NEED_L2 ||
                                    state[i] == STATE_WAIT_FILL);
    end
  endfunction

  logic [QUEUE_DEPTH-1:0] ar_misses;
  logic [QUEUE_DEPTH-1:0] ar_same_id;
  logic [QUEUE_DEPTH-1:0] aw_misses;

  always_comb begin
    ar_misses = translating(ar_queue_valid, ar_queue_state);
    aw_misses = translating(aw_queue_valid, aw_queue_state);
    for (int i = 0; i < QUEUE_DEPTH; i++) ar_same_id[i] = ar_queue_req[i].id == ar_s1_id;
  end

  c_hit_under_miss :
  cover property (ar_direct && (ar_misses & ~ar_same_id) != '0);

  c_hit_behind_own_miss :
  cover property (ar_s1_valid && ar_hit_ready && (ar_misses & ar_same_id) != '0);

  // W-buffer rule
  c_write_passes :
  cover property (aw_direct && aw_misses != '0);

  c_write_held_by_wbuf :
  cover property (aw_s1_valid && aw_hit_ready && !aw_id_busy[aw_s1_id] && aw_misses != '0 &&
                  !aw_fits);

  // Prefetch
  logic [UTLB_ENTRIES-1:0] prefetched;

  always_ff @(posedge clk) begin
    if (!rst_n) prefetched <= '0;
    else begin
      for (int i = 0; i < UTLB_ENTRIES; i++) begin
        if (install_onehot[i]) prefetched[i] <= fill_prefetch && !slot_demand[l2_fill_tag];
      end
    end
  end

  c_prefetch_issued :
  cover property (l2_req_valid && l2_req_ready && l2_req.prefetch);

  c_prefetch_used :
  cover property ((ar_touch && (ar_hits & prefetched) != '0) ||
                  (aw_touch && (aw_hits & prefetched) != '0));

  // Error read burst against open downstream bursts
  c_error_burst_held :
  cover property (r_error_valid && !r_error_busy && !r_error_start && r_open_bursts != '0);

  c_error_burst_forced :
  cover property (r_error_start && r_open_bursts != '0);

  // Pending queues against a model that numbers every push. An entry leaves by issue or by
  // the end of its error response, never while an earlier push of its ID is queued, and the
  // count of pushes less departures is the number of valid entries.
  for (genvar dir = 0; dir < 2; dir++) begin : g_queue
    logic [QUEUE_DEPTH-1:0] leave;
    logic [QUEUE_DEPTH-1:0] earlier_same_id;
    logic [QUEUE_DEPTH-1:0] picks;
    int unsigned pushes;
    int unsigned number[QUEUE_DEPTH];
    logic [ID_WIDTH-1:0] id[QUEUE_DEPTH];
    int held;

    always_comb begin
      leave = q_issue_take[dir] ? q_issue_select[dir] : '0;
      if (q_error_done[dir]) leave[q_error_done_index[dir]] = 1'b1;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        earlier_same_id[i] = 1'b0;
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          if (q_valid[dir][j] && id[j] == id[i] && number[j] < number[i]) begin
            earlier_same_id[i] = 1'b1;
          end
        end
      end
      picks = q_issue_select[dir] | q_sink_select[dir] | q_error_select[dir] |
          q_record_select[dir] | q_retry_select[dir] | q_ask_select[dir];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pushes <= 0;
        held   <= 0;
      end else begin
        held <= held + int'(q_push[dir] != '0) - $countones(leave);
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          if (q_push[dir][i]) begin
            number[i] <= pushes;
            id[i] <= q_push_id[dir];
          end
        end
        if (q_push[dir] != '0) pushes <= pushes + 1;
      end
    end

    a_queue_push_free :
    assert property ((q_push[dir] & q_valid[dir]) == '0)
    else failed($sformatf("a_queue_push_free[%0d]", dir));
    a_queue_leave_valid :
    assert property ((leave & ~q_valid[dir]) == '0)
    else failed($sformatf("a_queue_leave_valid[%0d]", dir));
    a_queue_pick_valid :
    assert property ((picks & ~q_valid[dir]) == '0)
    else failed($sformatf("a_queue_pick_valid[%0d]", dir));
    a_queue_id_order :
    assert property ((leave & earlier_same_id) == '0)
    else failed($sformatf("a_queue_id_order[%0d]", dir));
    a_queue_held :
    assert property ($countones(q_valid[dir]) == held)
    else failed($sformatf("a_queue_held[%0d]", dir));
    a_queue_free_count :
    assert property (int'(q_free[dir]) == QUEUE_DEPTH - held)
    else failed($sformatf("a_queue_free_count[%0d]", dir));
  end

  // Queue bookkeeping of a simulation-only model
  /* verilator lint_off BLKSEQ */

  // Client-side AXI rule the port relies on: WLAST sits where the AW length says. The port
  // counts beats from AW, so a misplaced WLAST is reported here. W may run ahead of AW.
  int aw_beats_q[$];
  bit w_last_q[$];
  int beat_in_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_beats_q.delete();
      w_last_q.delete();
      beat_in_write = 0;
    end else begin
      if (c_aw_valid && c_aw_ready) aw_beats_q.push_back(int'(c_aw.len) + 1);
      if (c_w_valid && c_w_ready) w_last_q.push_back(c_w_last);
      while (aw_beats_q.size() > 0 && w_last_q.size() > 0) begin
        bit last;
        last = w_last_q.pop_front();
        beat_in_write++;
        a_client_wlast :
        assert (last == (beat_in_write == aw_beats_q[0]))
        else failed("a_client_wlast");
        if (beat_in_write == aw_beats_q[0]) begin
          void'(aw_beats_q.pop_front());
          beat_in_write = 0;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */
endmodule
