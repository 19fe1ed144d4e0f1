// Page-table walker. Eight slots hold walks, and every walk step goes through
// one shared pipeline (kt_ptw_pipe) that looks up the walk caches (kt_pwc),
// checks the PTE and picks the next table read. A slot keeps at most one read
// outstanding, under its own ARID. A miss for a page and context that a live
// walk already serves attaches to that walk, and the walk answers every attached
// requester with one response. Four fetch slots of their own read stream
// descriptors under ARIDs 8 to 11, side by side with the walks.
module kt_ptw
  import kt_pkg::*;
  import kt_ptw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kt_walk_if.walker walk,
    kt_desc_if.walker desc,
    kt_axi_if.read_master table_port,
    kt_inv_if.unit inv,
    kt_fault_if.source fault,
    output logic idle
);

  localparam int TABLE_ID_WIDTH = table_port.ID_WIDTH;
  localparam int TABLE_USER_WIDTH = table_port.USER_WIDTH;

  // Slot table
  logic [WALK_SLOTS-1:0] slot_valid;
  phase_e [WALK_SLOTS-1:0] slot_phase;
  logic [WALK_SLOTS-1:0] slot_stale;
  slot_info_t [WALK_SLOTS-1:0] slot_info;
  walk_state_t [WALK_SLOTS-1:0] walk_state;
  pte_t [WALK_SLOTS-1:0] slot_pte;
  logic [WALK_SLOTS-1:0] slot_inv;
  logic [WALK_SLOTS-1:0] slot_epoch;

  always_comb begin
    for (int slot = 0; slot < WALK_SLOTS; slot++) begin
      slot_inv[slot] =
          inv_covers_world(inv.apply, inv.cmd.op, inv.cmd.world, slot_info[slot].ctx.world);
      slot_epoch[slot] = slot_info[slot].epoch;
    end
  end

  // Pipeline and walk caches
  kt_pwc_if pwc_bus ();

  logic [WALK_SLOTS-1:0] pass_request;
  logic pick_valid;
  logic [WALK_SLOT_WIDTH-1:0] pick_slot;
  logic step_valid;
  logic [WALK_SLOT_WIDTH-1:0] step_slot;
  logic step_finished;
  walk_state_t step_state;
  logic [1:0] install_pending;

  always_comb begin
    for (int slot = 0; slot < WALK_SLOTS; slot++) begin
      pass_request[slot] = slot_valid[slot] && slot_phase[slot] == PHASE_PASS;
    end
  end

  assign pwc_bus.clear_valid = inv.apply;
  assign pwc_bus.clear_cmd = '{
          op: inv.cmd.op,
          world: inv.cmd.world,
          vmid: inv.cmd.vmid,
          asid: inv.cmd.asid,
          vpn: inv.cmd.vpn
      };

  kt_ptw_pipe u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .pass_request(pass_request),
      .slot_info(slot_info),
      .walk_state(walk_state),
      .slot_pte(slot_pte),
      .slot_stale(slot_stale),
      .apply(inv.apply),
      .pick_valid(pick_valid),
      .pick_slot(pick_slot),
      .step_valid(step_valid),
      .step_slot(step_slot),
      .step_finished(step_finished),
      .step_state(step_state),
      .install_pending(install_pending),
      .pwc(pwc_bus)
  );

  kt_pwc u_pwc (
      .clk  (clk),
      .rst_n(rst_n),
      .pwc  (pwc_bus)
  );

  // New requests: attach to a live walk of the same page and context, or take
  // the lowest free slot
  walk_req_t request;
  logic [WALK_SLOTS-1:0] attach_match;
  logic [WALK_SLOTS-1:0] join_select;
  logic attach;
  logic [WALK_SLOT_WIDTH-1:0] walk_free_slot;
  logic any_free;
  logic walk_start;
  logic fill_free;
  logic start_stale;
  slot_info_t new_walk;

  assign request = walk.req;

  always_comb begin
    for (int slot = 0; slot < WALK_SLOTS; slot++) begin
      attach_match[slot] = slot_valid[slot] && !slot_stale[slot] &&
          !slot_inv[slot] && slot_phase[slot] != PHASE_DONE && !slot_info[slot].no_merge &&
          !slot_info[slot].port_mask[request.port] && slot_info[slot].ctx == request.req.ctx &&
          slot_info[slot].addr[VA_WIDTH-1:PAGE_SHIFT] == request.req.addr[VA_WIDTH-1:PAGE_SHIFT];
    end
  end

  // Lowest matching slot, one-hot
  always_comb begin
    logic lower_match;
    lower_match = 1'b0;
    for (int slot = 0; slot < WALK_SLOTS; slot++) begin
      join_select[slot] = walk.req_valid && !request.req.no_merge && attach_match[slot] &&
          !lower_match;
      lower_match = lower_match || attach_match[slot];
    end
  end

  assign attach = |attach_match && !request.req.no_merge;
  assign any_free = !(&slot_valid);
  assign walk_free_slot = lowest_set(~slot_valid);

  assign walk.req_ready = rst_n && (attach || any_free);
  assign walk_start = walk.req_valid && any_free && !attach;

  // The lowest free slot takes every offered request, whether the request
  // starts a walk there or attaches elsewhere. The attach compare settles late
  // in the cycle, so it steers only the slot's valid bit and the join, and
  // nothing reads the phase, stale bit or contents of a free slot.
  assign fill_free = walk.req_valid && any_free;

  // A walk started in the cycle of an apply of its world is in flight at the
  // end of that cycle, so it starts stale. So does the walk of a stale lookup,
  // whose roots may come from a descriptor set older than the invalidation.
  assign start_stale = request.req.stale || inv_covers_world(
      inv.apply, inv.cmd.op, inv.cmd.world, request.req.ctx.world
  );

  always_comb begin
    new_walk = '0;
    new_walk.ctx = request.req.ctx;
    new_walk.s1_root = request.req.s1_root;
    new_walk.s2_root = request.req.s2_root;
    new_walk.addr = request.req.addr;
    new_walk.access = request.req.access;
    new_walk.sid = request.req.sid;
    new_walk.port = request.port;
    new_walk.no_merge = request.req.no_merge;
    new_walk.speculative = request.req.prefetch;
    new_walk.port_mask[request.port] = 1'b1;
    new_walk.tags[request.port] = request.req.tag;
    new_walk.epoch = inv.epoch;
  end

  // Descriptor fetch slots
  logic [DESC_FETCHES-1:0] fetch_valid;
  logic [DESC_FETCHES-1:0] fetch_waiting;
  logic [DESC_FETCHES-1:0] fetch_reading;
  logic [DESC_FETCHES-1:0] fetch_stale;
  logic [DESC_FETCHES-1:0] fetch_epoch;
  logic [DESC_FETCHES-1:0] fetch_world;
  logic [DESC_FETCHES-1:0] fetch_error;
  logic [DESC_FETCHES-1:0][1:0] fetch_beat;
  logic [DESC_FETCHES-1:0][SID_WIDTH-1:0] fetch_sid;
  logic [DESC_FETCHES-1:0][DESC_TAG_WIDTH-1:0] fetch_tag;
  logic [DESC_FETCHES-1:0][PA_WIDTH-1:0] fetch_addr;
  logic [DESC_FETCHES-1:0][DESC_USED_WORDS-1:0][T_DATA_WIDTH-1:0] fetch_data;
  logic [DESC_FETCHES-1:0] fetch_inv;
  logic [DESC_FETCH_WIDTH-1:0] fetch_free;
  logic desc_start;

  always_comb begin
    fetch_free = '0;
    for (int index = DESC_FETCHES - 1; index >= 0; index--) begin
      if (!fetch_valid[index]) fetch_free = DESC_FETCH_WIDTH'(unsigned'(index));
    end
    for (int index = 0; index < DESC_FETCHES; index++) begin
      fetch_inv[index] = inv_covers_world(inv.apply, inv.cmd.op, inv.cmd.world, fetch_world[index]);
    end
  end

  assign desc.req_ready = rst_n && !(&fetch_valid);
  assign desc_start = desc.req_valid && desc.req_ready;

  // Read issue. Walk reads and descriptor fetches share the AR register and
  // take turns when both wait. Both pick round-robin, because under a slow
  // table port a fixed order lets the low fetch slots refill and go first for
  // good. The fetch pick reuses the walk-slot arbiter with the upper requests
  // tied low.
  logic [WALK_SLOTS-1:0] issue_request;
  logic [WALK_SLOT_WIDTH-1:0] issue_slot;
  logic [WALK_SLOT_WIDTH-1:0] last_issue;
  logic [DESC_FETCH_WIDTH-1:0] fetch_pick;
  logic [DESC_FETCH_WIDTH-1:0] last_fetch;
  logic ar_free;
  logic issue;
  logic issue_fetch;
  logic fetch_turn;
  logic ar_valid;
  logic [TABLE_ID_WIDTH-1:0] ar_id;
  logic [PA_WIDTH-1:0] ar_addr;
  logic [7:0] ar_len;
  logic ar_world;

  always_comb begin
    for (int slot = 0; slot < WALK_SLOTS; slot++) begin
      issue_request[slot] = slot_valid[slot] && slot_phase[slot] == PHASE_ISSUE;
    end
  end

  assign issue_slot = round_robin(issue_request, last_issue);
  assign fetch_pick = DESC_FETCH_WIDTH'(round_robin(
      WALK_SLOTS'(fetch_waiting), WALK_SLOT_WIDTH'(last_fetch)
  ));
  assign ar_free = !ar_valid || table_port.ar_ready;
  assign issue_fetch = ar_free && |fetch_waiting && (fetch_turn || !(|issue_request));
  assign issue = ar_free && |issue_request && !issue_fetch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid   <= 1'b0;
      last_issue <= '0;
      last_fetch <= '0;
      fetch_turn <= 1'b0;
    end else begin
      if (issue || issue_fetch) ar_valid <= 1'b1;
      else if (table_port.ar_ready) ar_valid <= 1'b0;
      if (issue) last_issue <= issue_slot;
      if (issue_fetch) last_fetch <= fetch_pick;
      if (issue || issue_fetch) fetch_turn <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ar_id <= TABLE_ID_WIDTH'(issue_slot);
      ar_addr <= walk_state[issue_slot].read_addr;
      ar_len <= PTE_LEN;
      ar_world <= slot_info[issue_slot].ctx.world;
    end else if (issue_fetch) begin
      ar_id <= TABLE_ID_WIDTH'(DESC_ID_BASE) + TABLE_ID_WIDTH'(fetch_pick);
      ar_addr <= fetch_addr[fetch_pick];
      ar_len <= DESC_LEN;
      ar_world <= fetch_world[fetch_pick];
    end
  end

  assign table_port.ar_valid = rst_n && ar_valid;
  assign table_port.ar_id = ar_id;
  assign table_port.ar_addr = ar_addr;
  assign table_port.ar_len = ar_len;
  assign table_port.ar_size = TABLE_SIZE;
  assign table_port.ar_burst = BURST_INCR;
  assign table_port.ar_lock = 1'b0;
  assign table_port.ar_cache = TABLE_CACHE;
  assign table_port.ar_prot = {1'b0, ar_world, 1'b1};
  assign table_port.ar_qos = '0;
  assign table_port.ar_user = TABLE_USER_WIDTH'(0);

  // Read data. Every beat is taken at once; a beat for an ID with no read
  // outstanding is dropped.
  logic [WALK_SLOT_WIDTH-1:0] r_slot;
  logic [DESC_FETCH_WIDTH-1:0] r_fetch;
  logic r_walk;
  logic r_desc;

  assign table_port.r_ready = rst_n;
  assign r_slot = table_port.r_id[WALK_SLOT_WIDTH-1:0];
  assign r_fetch = table_port.r_id[DESC_FETCH_WIDTH-1:0];
  assign r_walk = table_port.r_valid && rst_n && table_port.r_id < TABLE_ID_WIDTH'(WALK_SLOTS) &&
      slot_valid[r_slot] && slot_phase[r_slot] == PHASE_READ;
  assign r_desc = table_port.r_valid && rst_n &&
      table_port.r_id[TABLE_ID_WIDTH-1:DESC_FETCH_WIDTH] ==
      (TABLE_ID_WIDTH - DESC_FETCH_WIDTH)'(DESC_ID_BASE / DESC_FETCHES) && fetch_reading[r_fetch];

  // Fetch answers. The last beat of a fetch is registered and answered in the
  // next cycle, which frees its slot. One beat arrives per cycle, so answers
  // never collide.
  logic answer_fetch;
  logic [DESC_FETCH_WIDTH-1:0] answer_index;

  always_ff @(posedge clk) begin
    if (!rst_n) answer_fetch <= 1'b0;
    else answer_fetch <= r_desc && table_port.r_last;
  end

  always_ff @(posedge clk) begin
    answer_index <= r_fetch;
  end

  assign desc.rsp_valid = rst_n && answer_fetch;
  assign desc.rsp.world = fetch_world[answer_index];
  assign desc.rsp.sid   = fetch_sid[answer_index];
  assign desc.rsp.tag   = fetch_tag[answer_index];
  assign desc.rsp.error = fetch_error[answer_index];
  assign desc.rsp.stale = fetch_stale[answer_index] || fetch_inv[answer_index];
  assign desc.rsp.data  = fetch_data[answer_index];

  // Fetch slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid   <= '0;
      fetch_waiting <= '0;
      fetch_reading <= '0;
    end else begin
      if (answer_fetch) fetch_valid[answer_index] <= 1'b0;
      if (issue_fetch) begin
        fetch_waiting[fetch_pick] <= 1'b0;
        fetch_reading[fetch_pick] <= 1'b1;
      end
      if (r_desc && table_port.r_last) fetch_reading[r_fetch] <= 1'b0;
      if (desc_start) begin
        fetch_valid[fetch_free]   <= 1'b1;
        fetch_waiting[fetch_free] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < DESC_FETCHES; index++) begin
      if (fetch_inv[index]) fetch_stale[index] <= 1'b1;
    end
    if (r_desc) begin
      fetch_beat[r_fetch]  <= fetch_beat[r_fetch] + 1'b1;
      fetch_error[r_fetch] <= fetch_error[r_fetch] || table_port.r_resp[1];
      if (fetch_beat[r_fetch] < 2'(DESC_USED_WORDS)) begin
        fetch_data[r_fetch][fetch_beat[r_fetch]] <= table_port.r_data[T_DATA_WIDTH-1:0];
      end
    end
    if (desc_start) begin
      fetch_stale[fetch_free] <= inv_covers_world(
          inv.apply, inv.cmd.op, inv.cmd.world, desc.req.world
      );
      fetch_epoch[fetch_free] <= inv.epoch;
      fetch_world[fetch_free] <= desc.req.world;
      fetch_sid[fetch_free] <= desc.req.sid;
      fetch_tag[fetch_free] <= desc.req.tag;
      fetch_addr[fetch_free] <= desc.req.addr;
      fetch_beat[fetch_free] <= '0;
      fetch_error[fetch_free] <= 1'b0;
    end
  end

  // Walk answer. The slot is held while the L2 is not ready, so only stale can
  // change under it: an invalidation may still land and must not be lost.
  logic [WALK_SLOTS-1:0] answer_request;
  logic [WALK_SLOT_WIDTH-1:0] answer_slot;
  logic [WALK_SLOT_WIDTH-1:0] held_slot;
  logic [WALK_SLOT_WIDTH-1:0] last_answer;
  logic answer_held;
  logic answer;
  ctx_t answer_ctx;
  logic [VA_WIDTH-1:0] answer_addr;
  fault_info_t answer_fault;

  always_comb begin
    for (int slot = 0; slot < WALK_SLOTS; slot++) begin
      answer_request[slot] = slot_valid[slot] && slot_phase[slot] == PHASE_DONE;
    end
  end

  // Finished walks answer round-robin. While the L2 takes answers slowly, low
  // slots can finish again before every answer, and a fixed order would hold a
  // high slot for as long as that lasts.
  assign answer_slot = answer_held ? held_slot : round_robin(answer_request, last_answer);
  assign walk.rsp_valid = rst_n && (answer_held || |answer_request);
  assign answer = walk.rsp_valid && walk.rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_held <= 1'b0;
      last_answer <= '0;
    end else begin
      answer_held <= walk.rsp_valid && !walk.rsp_ready;
      if (answer) last_answer <= answer_slot;
    end
  end

  always_ff @(posedge clk) begin
    held_slot <= answer_slot;
  end

  // The GPA of a final-address fault takes its offset from the first demand
  // requester, which may have attached after the walk started.
  always_comb begin
    answer_ctx   = slot_info[answer_slot].ctx;
    answer_addr  = slot_info[answer_slot].addr;
    answer_fault = walk_state[answer_slot].fault;
    if (answer_fault.stage == 2'd2 && !answer_fault.implicit) begin
      answer_fault.gpa[PAGE_SHIFT-1:0] = answer_addr[PAGE_SHIFT-1:0];
    end
  end

  assign walk.rsp.port_mask = slot_info[answer_slot].port_mask;
  assign walk.rsp.tags = slot_info[answer_slot].tags;
  assign walk.rsp.stale = slot_stale[answer_slot] || slot_inv[answer_slot];
  assign walk.rsp.entry.ctx = answer_ctx;
  assign walk.rsp.entry.vpn = answer_addr[VA_WIDTH-1:PAGE_SHIFT];
  assign walk.rsp.entry.ppn = walk_state[answer_slot].ppn;
  assign walk.rsp.entry.size = walk_state[answer_slot].size;
  assign walk.rsp.entry.s1_size = walk_state[answer_slot].s1_size;
  assign walk.rsp.entry.is_global = walk_state[answer_slot].s1_global;
  assign walk.rsp.entry.perm = walk_state[answer_slot].perm;
  assign walk.rsp.fault = answer_fault;

  // Fault record for a walk with a demand requester
  logic record_valid;
  fault_rec_t record;

  always_ff @(posedge clk) begin
    if (!rst_n) record_valid <= 1'b0;
    else begin
      record_valid <= answer && answer_fault.cause != FAULT_NONE &&
          !slot_info[answer_slot].speculative;
    end
  end

  always_ff @(posedge clk) begin
    if (answer) begin
      record.world <= answer_ctx.world;
      record.cause <= answer_fault.cause;
      record.stage <= answer_fault.stage;
      record.implicit <= answer_fault.implicit;
      record.access <= slot_info[answer_slot].access;
      record.port <= slot_info[answer_slot].port;
      record.sid <= slot_info[answer_slot].sid;
      record.addr <= answer_addr;
      record.gpa <= answer_fault.gpa;
      record.vmid <= answer_ctx.vmid;
      record.asid <= answer_ctx.asid;
    end
  end

  assign fault.valid  = rst_n && record_valid;
  assign fault.record = record;

  // Slot control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_phase <= '{default: PHASE_PASS};
      slot_stale <= '0;
    end else begin
      for (int slot = 0; slot < WALK_SLOTS; slot++) begin
        if (slot_inv[slot]) slot_stale[slot] <= 1'b1;

        if (pick_valid && pick_slot == WALK_SLOT_WIDTH'(slot)) slot_phase[slot] <= PHASE_BUSY;
        if (step_valid && step_slot == WALK_SLOT_WIDTH'(slot)) begin
          slot_phase[slot] <= step_finished ? PHASE_DONE : PHASE_ISSUE;
        end
        if (issue && issue_slot == WALK_SLOT_WIDTH'(slot)) slot_phase[slot] <= PHASE_READ;
        if (r_walk && r_slot == WALK_SLOT_WIDTH'(slot)) slot_phase[slot] <= PHASE_PASS;
        if (answer && answer_slot == WALK_SLOT_WIDTH'(slot)) slot_valid[slot] <= 1'b0;

        if (fill_free && walk_free_slot == WALK_SLOT_WIDTH'(slot)) begin
          slot_phase[slot] <= PHASE_PASS;
          slot_stale[slot] <= start_stale;
        end
        if (walk_start && walk_free_slot == WALK_SLOT_WIDTH'(slot)) slot_valid[slot] <= 1'b1;
      end
    end
  end

  // Slot contents
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WALK_SLOTS; slot++) begin
      if (fill_free && walk_free_slot == WALK_SLOT_WIDTH'(slot)) begin
        slot_info[slot] <= new_walk;
        walk_state[slot].start <= 1'b1;
      end

      // A demand joining a prefetch walk becomes its first demand requester.
      // The compare has matched its page, so only the page offset is written.
      if (join_select[slot]) begin
        slot_info[slot].port_mask[request.port] <= 1'b1;
        slot_info[slot].tags[request.port] <= request.req.tag;
        if (slot_info[slot].speculative && !request.req.prefetch) begin
          slot_info[slot].speculative <= 1'b0;
          slot_info[slot].addr[PAGE_SHIFT-1:0] <= request.req.addr[PAGE_SHIFT-1:0];
          slot_info[slot].access <= request.req.access;
          slot_info[slot].sid <= request.req.sid;
          slot_info[slot].port <= request.port;
        end
      end

      if (step_valid && step_slot == WALK_SLOT_WIDTH'(slot)) walk_state[slot] <= step_state;
      if (r_walk && r_slot == WALK_SLOT_WIDTH'(slot)) begin
        slot_pte[slot] <= pte_unpack(table_port.r_data[T_DATA_WIDTH-1:0], table_port.r_resp[1]);
      end
    end
  end

  // Epochs and idle
  always_comb begin
    for (int epoch = 0; epoch < 2; epoch++) begin
      inv.pending[epoch] = |(slot_valid & ~(slot_epoch ^ {WALK_SLOTS{1'(epoch)}})) ||
          |(fetch_valid & ~(fetch_epoch ^ {DESC_FETCHES{1'(epoch)}})) || install_pending[epoch];
    end
  end

  assign inv.busy = 1'b0;
  assign idle = !(|slot_valid) && !(|fetch_valid) && !(|install_pending) && !record_valid;

endmodule
