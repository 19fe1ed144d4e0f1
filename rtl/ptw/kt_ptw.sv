// Page-table walker. Eight slots hold walks and descriptor fetches, and every
// walk step goes through one shared pipeline (kt_ptw_pipe) that looks up the
// walk caches (kt_pwc), checks the PTE and picks the next table read. A slot
// keeps at most one read outstanding, under its own ARID. A miss for a page and
// context that a live walk already serves attaches to that walk, and the walk
// answers every attached requester with one response.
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
  logic [WALK_SLOTS-1:0] slot_desc;
  logic [WALK_SLOTS-1:0] slot_epoch;

  always_comb begin
    for (int slot = 0; slot < WALK_SLOTS; slot++) begin
      slot_inv[slot] =
          inv_covers_world(inv.apply, inv.cmd.op, inv.cmd.world, slot_info[slot].ctx.world);
      slot_desc[slot] = slot_valid[slot] && slot_info[slot].desc;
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
  // a free slot. Walks take the lowest free slot and descriptor fetches the
  // highest; when both need the last one they take turns.
  walk_req_t request;
  logic [WALK_SLOTS-1:0] attach_match;
  logic attach;
  logic [WALK_SLOT_WIDTH-1:0] attach_slot;
  logic [WALK_SLOT_WIDTH-1:0] walk_free_slot;
  logic [WALK_SLOT_WIDTH-1:0] desc_free_slot;
  logic any_free;
  logic desc_active;
  logic contended;
  logic desc_first;
  logic walk_start;
  logic walk_join;
  logic desc_start;
  slot_info_t new_walk;
  slot_info_t new_desc;

  assign request = walk.req;

  always_comb begin
    for (int slot = 0; slot < WALK_SLOTS; slot++) begin
      attach_match[slot] = slot_valid[slot] && !slot_info[slot].desc && !slot_stale[slot] &&
          !slot_inv[slot] && slot_phase[slot] != PHASE_DONE && !slot_info[slot].no_merge &&
          !slot_info[slot].port_mask[request.port] && slot_info[slot].ctx == request.req.ctx &&
          slot_info[slot].addr[VA_WIDTH-1:PAGE_SHIFT] == request.req.addr[VA_WIDTH-1:PAGE_SHIFT];
    end
  end

  assign attach = |attach_match && !request.req.no_merge;
  assign attach_slot = lowest_set(attach_match);
  assign any_free = !(&slot_valid);
  assign walk_free_slot = lowest_set(~slot_valid);
  assign desc_free_slot = highest_set(~slot_valid);
  assign desc_active = |slot_desc;
  assign contended = walk.req_valid && !attach && desc.req_valid && !desc_active &&
      walk_free_slot == desc_free_slot;

  assign walk.req_ready = rst_n && (attach || (any_free && !(contended && desc_first)));
  assign desc.req_ready = rst_n && any_free && !desc_active && !(contended && !desc_first);
  assign walk_start = walk.req_valid && walk.req_ready && !attach;
  assign walk_join = walk.req_valid && walk.req_ready && attach;
  assign desc_start = desc.req_valid && desc.req_ready;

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

    new_desc = '0;
    new_desc.desc = 1'b1;
    new_desc.ctx.world = desc.req.world;
    new_desc.addr = VA_WIDTH'(desc.req.addr);
    new_desc.sid = desc.req.sid;
    new_desc.epoch = inv.epoch;
  end

  // Read issue
  logic [WALK_SLOTS-1:0] issue_request;
  logic [WALK_SLOT_WIDTH-1:0] issue_slot;
  logic [WALK_SLOT_WIDTH-1:0] last_issue;
  logic issue;
  logic ar_valid;
  logic [WALK_SLOT_WIDTH-1:0] ar_slot;
  logic [PA_WIDTH-1:0] ar_addr;
  logic [7:0] ar_len;
  logic ar_world;

  always_comb begin
    for (int slot = 0; slot < WALK_SLOTS; slot++) begin
      issue_request[slot] = slot_valid[slot] && slot_phase[slot] == PHASE_ISSUE;
    end
  end

  assign issue_slot = round_robin(issue_request, last_issue);
  assign issue = |issue_request && (!ar_valid || table_port.ar_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid   <= 1'b0;
      last_issue <= '0;
    end else if (issue) begin
      ar_valid   <= 1'b1;
      last_issue <= issue_slot;
    end else if (table_port.ar_ready) begin
      ar_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ar_slot <= issue_slot;
      ar_addr <= slot_info[issue_slot].desc ? slot_info[issue_slot].addr[PA_WIDTH-1:0] :
          walk_state[issue_slot].read_addr;
      ar_len <= slot_info[issue_slot].desc ? DESC_LEN : PTE_LEN;
      ar_world <= slot_info[issue_slot].ctx.world;
    end
  end

  assign table_port.ar_valid = rst_n && ar_valid;
  assign table_port.ar_id = TABLE_ID_WIDTH'(ar_slot);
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
  logic r_expected;
  logic r_walk;
  logic r_desc;

  assign table_port.r_ready = rst_n;
  assign r_slot = table_port.r_id[WALK_SLOT_WIDTH-1:0];
  assign r_expected = table_port.r_valid && rst_n &&
      table_port.r_id < TABLE_ID_WIDTH'(WALK_SLOTS) && slot_valid[r_slot] &&
      slot_phase[r_slot] == PHASE_READ;
  assign r_walk = r_expected && !slot_info[r_slot].desc;
  assign r_desc = r_expected && slot_info[r_slot].desc;

  // Descriptor fetch, one at a time
  logic [WALK_SLOT_WIDTH-1:0] desc_slot;
  logic [1:0] desc_beat;
  logic desc_error;
  logic [DESC_WORDS-1:0][T_DATA_WIDTH-1:0] desc_data;
  logic desc_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_slot  <= '0;
      desc_beat  <= '0;
      desc_error <= 1'b0;
    end else if (desc_start) begin
      desc_slot  <= desc_free_slot;
      desc_beat  <= '0;
      desc_error <= 1'b0;
    end else if (r_desc) begin
      desc_beat  <= desc_beat + 1'b1;
      desc_error <= desc_error || table_port.r_resp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (r_desc) desc_data[desc_beat] <= table_port.r_data[T_DATA_WIDTH-1:0];
  end

  assign desc_done = slot_desc[desc_slot] && slot_phase[desc_slot] == PHASE_DONE;
  assign desc.rsp_valid = rst_n && desc_done;
  assign desc.rsp.world = slot_info[desc_slot].ctx.world;
  assign desc.rsp.sid = slot_info[desc_slot].sid;
  assign desc.rsp.error = desc_error;
  assign desc.rsp.stale = slot_stale[desc_slot] || slot_inv[desc_slot];
  assign desc.rsp.data = desc_data;

  // Walk answer. The slot is held while the L2 is not ready, so only stale can
  // change under it: an invalidation may still land and must not be lost.
  logic [WALK_SLOTS-1:0] answer_request;
  logic [WALK_SLOT_WIDTH-1:0] answer_slot;
  logic [WALK_SLOT_WIDTH-1:0] held_slot;
  logic answer_held;
  logic answer;
  ctx_t answer_ctx;
  logic [VA_WIDTH-1:0] answer_addr;
  fault_info_t answer_fault;

  always_comb begin
    for (int slot = 0; slot < WALK_SLOTS; slot++) begin
      answer_request[slot] = slot_valid[slot] && !slot_info[slot].desc &&
          slot_phase[slot] == PHASE_DONE;
    end
  end

  assign answer_slot = answer_held ? held_slot : lowest_set(answer_request);
  assign walk.rsp_valid = rst_n && (answer_held || |answer_request);
  assign answer = walk.rsp_valid && walk.rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) answer_held <= 1'b0;
    else answer_held <= walk.rsp_valid && !walk.rsp_ready;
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
      desc_first <= 1'b0;
    end else begin
      if (contended && (walk_start || desc_start)) desc_first <= !desc_first;

      for (int slot = 0; slot < WALK_SLOTS; slot++) begin
        if (slot_inv[slot]) slot_stale[slot] <= 1'b1;

        if (pick_valid && pick_slot == WALK_SLOT_WIDTH'(slot)) slot_phase[slot] <= PHASE_BUSY;
        if (step_valid && step_slot == WALK_SLOT_WIDTH'(slot)) begin
          slot_phase[slot] <= step_finished ? PHASE_DONE : PHASE_ISSUE;
        end
        if (issue && issue_slot == WALK_SLOT_WIDTH'(slot)) slot_phase[slot] <= PHASE_READ;
        if (r_walk && r_slot == WALK_SLOT_WIDTH'(slot)) slot_phase[slot] <= PHASE_PASS;
        if (r_desc && r_slot == WALK_SLOT_WIDTH'(slot) && table_port.r_last) begin
          slot_phase[slot] <= PHASE_DONE;
        end
        if (answer && answer_slot == WALK_SLOT_WIDTH'(slot)) slot_valid[slot] <= 1'b0;
        if (desc_done && desc_slot == WALK_SLOT_WIDTH'(slot)) slot_valid[slot] <= 1'b0;

        if (walk_start && walk_free_slot == WALK_SLOT_WIDTH'(slot)) begin
          slot_valid[slot] <= 1'b1;
          slot_phase[slot] <= PHASE_PASS;
          slot_stale[slot] <= 1'b0;
        end
        if (desc_start && desc_free_slot == WALK_SLOT_WIDTH'(slot)) begin
          slot_valid[slot] <= 1'b1;
          slot_phase[slot] <= PHASE_ISSUE;
          slot_stale[slot] <= 1'b0;
        end
      end
    end
  end

  // Slot contents
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WALK_SLOTS; slot++) begin
      if (walk_start && walk_free_slot == WALK_SLOT_WIDTH'(slot)) begin
        slot_info[slot] <= new_walk;
        walk_state[slot].start <= 1'b1;
      end
      if (desc_start && desc_free_slot == WALK_SLOT_WIDTH'(slot)) slot_info[slot] <= new_desc;

      // A demand joining a prefetch walk becomes its first demand requester
      if (walk_join && attach_slot == WALK_SLOT_WIDTH'(slot)) begin
        slot_info[slot].port_mask[request.port] <= 1'b1;
        slot_info[slot].tags[request.port] <= request.req.tag;
        if (slot_info[slot].speculative && !request.req.prefetch) begin
          slot_info[slot].speculative <= 1'b0;
          slot_info[slot].addr <= request.req.addr;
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
          install_pending[epoch];
    end
  end

  assign inv.busy = 1'b0;
  assign idle = !(|slot_valid) && !(|install_pending) && !record_valid;

endmodule
