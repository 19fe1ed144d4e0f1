// Stream descriptor cache. We hold 16 streams in flops, each with a secure
// and a normal half, and feed the table straight to every port's cycle-0
// match. Port misses are merged by (sid, world) into eight fetch trackers,
// and each tracker either reads the descriptor through the walker, tagged with
// its own number so that reads overlap and return in any order, or is answered
// not-permitted at once when its world's table is off or too short. A tracker
// made stale by an invalidation takes no further misses, and its answer goes
// to the ports marked stale and is not cached. An answer is registered,
// broadcast to all ports in the next cycle and written into the table at the
// end of that cycle, with written[] high.
module kt_ctx (
    input logic clk,
    input logic rst_n,
    kt_ctx_if.ctx ports[kt_pkg::NUM_PORTS],
    kt_desc_if.ctx desc,
    kt_cfg_if.unit cfg,
    kt_inv_if.unit inv,
    output logic idle
);
  import kt_pkg::*;

  localparam int FETCH_SLOTS = DESC_TRACKERS;
  localparam int FETCH_INDEX_WIDTH = DESC_TAG_WIDTH;
  localparam int DESC_OFFSET_BITS = $clog2(DESC_BYTES);
  localparam int PF_DIST_WIDTH = 3;
  localparam int S2_ROOT_ALIGN_BITS = 2;

  typedef struct packed {
    logic [SID_WIDTH-1:0] sid;
    logic world;
    logic error;
    logic install;
    logic stale;
    logic epoch;
    logic [CTX_INDEX_WIDTH-1:0] slot;
    desc_set_t set;
  } fill_stage_t;

  function automatic desc_set_t decode_set(logic [DESC_USED_WORDS-1:0][T_DATA_WIDTH-1:0] data);
    logic [PF_DIST_WIDTH-1:0] distance;
    distance = data[0][DESC_PF_DIST_LSB+:PF_DIST_WIDTH];
    decode_set.loaded = 1'b1;
    decode_set.permitted = data[0][DESC_VALID];
    decode_set.s1_enable = data[0][DESC_S1_ENABLE];
    decode_set.s2_enable = data[0][DESC_S2_ENABLE];
    decode_set.prefetch_enable = data[0][DESC_PF_ENABLE];
    decode_set.prefetch_distance = (distance == '0) ? PF_DIST_WIDTH'(1) : distance;
    decode_set.asid = data[0][DESC_ASID_LSB+:ASID_WIDTH];
    decode_set.vmid = data[0][DESC_VMID_LSB+:VMID_WIDTH];
    decode_set.s1_root = data[1][VPN_WIDTH-1:0];
    decode_set.s2_root = {data[2][PPN_WIDTH-1:S2_ROOT_ALIGN_BITS], S2_ROOT_ALIGN_BITS'(0)};
  endfunction

  function automatic logic [CTX_INDEX_WIDTH-1:0] first_slot(logic [CTX_ENTRIES-1:0] mask);
    first_slot = '0;
    for (int slot = CTX_ENTRIES - 1; slot >= 0; slot--) begin
      if (mask[slot]) first_slot = CTX_INDEX_WIDTH'(unsigned'(slot));
    end
  endfunction

  function automatic logic [FETCH_INDEX_WIDTH-1:0] first_fetch(logic [FETCH_SLOTS-1:0] mask);
    first_fetch = '0;
    for (int slot = FETCH_SLOTS - 1; slot >= 0; slot--) begin
      if (mask[slot]) first_fetch = FETCH_INDEX_WIDTH'(unsigned'(slot));
    end
  endfunction

  // Port signals
  logic [NUM_PORTS-1:0] miss_valid;
  logic [NUM_PORTS-1:0] miss_world;
  logic [NUM_PORTS-1:0][SID_WIDTH-1:0] miss_sid;
  logic [NUM_PORTS-1:0] miss_ready;
  logic desc_fill_valid;
  desc_fill_t desc_fill;
  ctx_entry_t [CTX_ENTRIES-1:0] entries;

  // Table
  logic [CTX_ENTRIES-1:0] valid_q;
  logic [CTX_ENTRIES-1:0][SID_WIDTH-1:0] sid_q;
  logic [CTX_ENTRIES-1:0][NUM_WORLDS-1:0] loaded_q;
  desc_set_t [CTX_ENTRIES-1:0][NUM_WORLDS-1:0] set_q;
  logic [CTX_ENTRIES-1:0] written_q;
  logic [CTX_INDEX_WIDTH-1:0] victim_q;

  // Fetch trackers
  logic [FETCH_SLOTS-1:0] fetch_valid_q;
  logic [FETCH_SLOTS-1:0] fetch_issued_q;
  logic [FETCH_SLOTS-1:0] fetch_deny_q;
  logic [FETCH_SLOTS-1:0] fetch_stale_q;
  logic [FETCH_SLOTS-1:0] fetch_epoch_q;
  logic [FETCH_SLOTS-1:0] fetch_world_q;
  logic [FETCH_SLOTS-1:0][SID_WIDTH-1:0] fetch_sid_q;

  // Request and answer registers
  logic req_valid_q;
  desc_req_t req_q;
  logic fill_valid_q;
  fill_stage_t fill_q;
  logic [PORT_WIDTH-1:0] port_turn_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign miss_valid[port] = ports[port].miss_valid;
    assign miss_world[port] = ports[port].miss_world;
    assign miss_sid[port] = ports[port].miss_sid;
    assign ports[port].miss_ready = miss_ready[port];
    assign ports[port].entries = entries;
    assign ports[port].written = written_q;
    assign ports[port].desc_fill_valid = desc_fill_valid;
    assign ports[port].desc_fill = desc_fill;
  end

  // Every apply of a world marks its fetches stale, whatever the opcode. We
  // do not decode which commands reach descriptors, and a spare refetch is cheap.
  logic [NUM_WORLDS-1:0] apply_world;

  always_comb begin
    for (int world = 0; world < NUM_WORLDS; world++) begin
      apply_world[world] = inv.apply && (inv.cmd.op == CMD_INV_ALL || inv.cmd.world == world[0]);
    end
  end

  // Miss acceptance. A miss joins only a tracker that no invalidation has
  // reached, so that a miss after an invalidation never waits for a read that
  // may return the old descriptor.
  logic [FETCH_SLOTS-1:0] fetch_joinable;
  logic [NUM_PORTS-1:0] miss_tracked;
  logic [NUM_PORTS-1:0] miss_fresh;
  logic [NUM_PORTS-1:0] miss_denied;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] miss_same;
  logic [PORT_WIDTH-1:0] winner;
  logic [FETCH_INDEX_WIDTH-1:0] free_fetch;
  logic allocate;

  always_comb begin
    for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
      fetch_joinable[slot] =
          fetch_valid_q[slot] && !fetch_stale_q[slot] && !apply_world[fetch_world_q[slot]];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      miss_tracked[port] = 1'b0;
      for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
        if (fetch_joinable[slot] && fetch_sid_q[slot] == miss_sid[port] &&
            fetch_world_q[slot] == miss_world[port]) begin
          miss_tracked[port] = 1'b1;
        end
      end
      miss_fresh[port] = miss_valid[port] && !miss_tracked[port];
      miss_denied[port] = !cfg.world[miss_world[port]].enable ||
          {1'b0, miss_sid[port]} >= cfg.world[miss_world[port]].strtab_size;
      for (int other = 0; other < NUM_PORTS; other++) begin
        miss_same[port][other] = miss_sid[port] == miss_sid[other] &&
            miss_world[port] == miss_world[other];
      end
    end
  end

  always_comb begin
    logic [PORT_WIDTH-1:0] candidate;
    logic found;
    winner = port_turn_q;
    found  = 1'b0;
    for (int step = 0; step < NUM_PORTS; step++) begin
      candidate = port_turn_q + PORT_WIDTH'(unsigned'(step));
      if (!found && miss_fresh[candidate]) begin
        winner = candidate;
        found  = 1'b1;
      end
    end
  end

  assign free_fetch = first_fetch(~fetch_valid_q);
  assign allocate   = (|miss_fresh) && !(&fetch_valid_q);

  // Ports asking for the winner's stream in the same cycle share its tracker
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      miss_ready[port] = rst_n && ((miss_valid[port] && miss_tracked[port]) ||
                                   (allocate && miss_fresh[port] && miss_same[port][winner]));
    end
  end

  // Answer selection
  logic [FETCH_SLOTS-1:0] rsp_match;
  logic [FETCH_SLOTS-1:0] deny_waiting;
  logic [FETCH_INDEX_WIDTH-1:0] deny_pick;
  logic deny_take;
  logic [FETCH_SLOTS-1:0] retire;
  logic fill_valid_d;
  fill_stage_t fill_d;

  always_comb begin
    for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
      rsp_match[slot] = fetch_valid_q[slot] && fetch_issued_q[slot] &&
          desc.rsp.tag == FETCH_INDEX_WIDTH'(unsigned'(slot));
    end
    // A not-permitted answer takes a cycle with no response. It cannot starve,
    // because every response needs four read beats on the table port.
    deny_waiting = fetch_valid_q & fetch_deny_q;
    deny_pick = first_fetch(deny_waiting);
    deny_take = !desc.rsp_valid && (|deny_waiting);
    retire = '0;
    if (desc.rsp_valid) retire = rsp_match;
    else if (deny_take) retire[deny_pick] = 1'b1;
  end

  // Install slot: the stream's own slot, else a free one, else round robin
  logic fill_fire;
  logic [CTX_ENTRIES-1:0] slot_busy;
  logic [CTX_ENTRIES-1:0] slot_match;
  logic [CTX_ENTRIES-1:0] slot_free;
  logic [CTX_INDEX_WIDTH-1:0] rotate_slot;
  logic [CTX_INDEX_WIDTH-1:0] install_slot;
  logic evict;

  // The slot lookup sees the table before the install in flight, so that
  // install is bypassed for its own stream and kept out of every other pick.
  always_comb begin
    fill_fire = fill_valid_q && fill_q.install && !apply_world[fill_q.world];
    for (int slot = 0; slot < CTX_ENTRIES; slot++) begin
      slot_busy[slot]  = fill_fire && fill_q.slot == CTX_INDEX_WIDTH'(unsigned'(slot));
      slot_match[slot] = valid_q[slot] && sid_q[slot] == desc.rsp.sid && !slot_busy[slot];
      slot_free[slot]  = !valid_q[slot] && !slot_busy[slot];
    end
    rotate_slot = slot_busy[victim_q] ? victim_q + 1'b1 : victim_q;
    evict = 1'b0;
    if (fill_fire && fill_q.sid == desc.rsp.sid) install_slot = fill_q.slot;
    else if (|slot_match) install_slot = first_slot(slot_match);
    else if (|slot_free) install_slot = first_slot(slot_free);
    else begin
      install_slot = rotate_slot;
      evict = 1'b1;
    end
  end

  always_comb begin
    fill_valid_d = 1'b0;
    fill_d = '0;
    if (desc.rsp_valid) begin
      fill_valid_d = 1'b1;
      fill_d.sid   = desc.rsp.sid;
      fill_d.world = desc.rsp.world;
      fill_d.error = desc.rsp.error;
      fill_d.epoch = |(rsp_match & fetch_epoch_q);
      fill_d.slot  = install_slot;
      if (!desc.rsp.error) fill_d.set = decode_set(desc.rsp.data);
      fill_d.stale = desc.rsp.stale || (|(rsp_match & fetch_stale_q)) ||
          apply_world[desc.rsp.world];
      fill_d.install = !desc.rsp.error && !fill_d.stale;
    end else if (deny_take) begin
      fill_valid_d = 1'b1;
      fill_d.sid = fetch_sid_q[deny_pick];
      fill_d.world = fetch_world_q[deny_pick];
      fill_d.stale = fetch_stale_q[deny_pick] || apply_world[fetch_world_q[deny_pick]];
      fill_d.epoch = fetch_epoch_q[deny_pick];
      fill_d.set.loaded = 1'b1;
    end
  end

  // Fetch issue
  logic [FETCH_SLOTS-1:0] issue_waiting;
  logic [FETCH_INDEX_WIDTH-1:0] issue_pick;
  logic issue;

  assign issue_waiting = fetch_valid_q & ~fetch_issued_q & ~fetch_deny_q;
  assign issue_pick = first_fetch(issue_waiting);
  assign issue = (!req_valid_q || desc.req_ready) && (|issue_waiting);

  // Tracker state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_q <= '0;
      fetch_issued_q <= '0;
      fetch_deny_q <= '0;
      fetch_stale_q <= '0;
      fetch_epoch_q <= '0;
      port_turn_q <= '0;
    end else begin
      for (int slot = 0; slot < FETCH_SLOTS; slot++) begin
        if (retire[slot]) fetch_valid_q[slot] <= 1'b0;
        if (apply_world[fetch_world_q[slot]]) fetch_stale_q[slot] <= 1'b1;
      end
      if (issue) fetch_issued_q[issue_pick] <= 1'b1;
      if (allocate) begin
        fetch_valid_q[free_fetch] <= 1'b1;
        fetch_issued_q[free_fetch] <= 1'b0;
        fetch_deny_q[free_fetch] <= miss_denied[winner];
        fetch_stale_q[free_fetch] <= apply_world[miss_world[winner]];
        fetch_epoch_q[free_fetch] <= inv.epoch;
        port_turn_q <= winner + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      fetch_sid_q[free_fetch]   <= miss_sid[winner];
      fetch_world_q[free_fetch] <= miss_world[winner];
    end
  end

  // Request register
  always_ff @(posedge clk) begin
    if (!rst_n) req_valid_q <= 1'b0;
    else if (issue) req_valid_q <= 1'b1;
    else if (desc.req_ready) req_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_q.world <= fetch_world_q[issue_pick];
      req_q.sid <= fetch_sid_q[issue_pick];
      req_q.tag <= issue_pick;
      req_q.addr <= cfg.world[fetch_world_q[issue_pick]].strtab_base +
          (PA_WIDTH'(fetch_sid_q[issue_pick]) << DESC_OFFSET_BITS);
    end
  end

  // Answer register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      written_q <= '0;
      victim_q <= '0;
    end else begin
      fill_valid_q <= fill_valid_d;
      written_q <= '0;
      if (fill_valid_d && fill_d.install) begin
        written_q[install_slot] <= 1'b1;
        if (evict) victim_q <= rotate_slot + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid_d) fill_q <= fill_d;
  end

  // Table update: invalidation clears, then the install
  logic [CTX_ENTRIES-1:0] install_here;
  logic [CTX_ENTRIES-1:0] valid_d;
  logic [CTX_ENTRIES-1:0][NUM_WORLDS-1:0] loaded_d;

  always_comb begin
    logic clear;
    logic same_stream;
    for (int slot = 0; slot < CTX_ENTRIES; slot++) begin
      install_here[slot] = slot_busy[slot];
      same_stream = valid_q[slot] && sid_q[slot] == fill_q.sid;
      for (int world = 0; world < NUM_WORLDS; world++) begin
        clear = inv.apply && (inv.cmd.op == CMD_INV_ALL ||
                              (inv.cmd.world == world[0] &&
                               (inv.cmd.op == CMD_INV_WORLD ||
                                (inv.cmd.op == CMD_INV_STREAM && sid_q[slot] == inv.cmd.sid))));
        loaded_d[slot][world] = loaded_q[slot][world] && !clear;
        if (install_here[slot]) begin
          if (fill_q.world == world[0]) loaded_d[slot][world] = 1'b1;
          else loaded_d[slot][world] = loaded_d[slot][world] && same_stream;
        end
      end
      valid_d[slot] = |loaded_d[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= '0;
      loaded_q <= '0;
    end else begin
      valid_q  <= valid_d;
      loaded_q <= loaded_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < CTX_ENTRIES; slot++) begin
      if (install_here[slot]) begin
        sid_q[slot] <= fill_q.sid;
        set_q[slot][fill_q.world] <= fill_q.set;
      end
    end
  end

  // Outputs
  always_comb begin
    for (int slot = 0; slot < CTX_ENTRIES; slot++) begin
      entries[slot].valid = valid_q[slot];
      entries[slot].sid   = sid_q[slot];
      for (int world = 0; world < NUM_WORLDS; world++) begin
        entries[slot].set[world] = set_q[slot][world];
        entries[slot].set[world].loaded = loaded_q[slot][world];
      end
    end
  end

  assign desc_fill_valid = rst_n && fill_valid_q;
  assign desc_fill.sid = fill_q.sid;
  assign desc_fill.world = fill_q.world;
  assign desc_fill.error = fill_q.error;
  assign desc_fill.stale = fill_q.stale || apply_world[fill_q.world];
  assign desc_fill.epoch = fill_q.epoch;
  assign desc_fill.set = fill_q.set;

  assign desc.req_valid = rst_n && req_valid_q;
  assign desc.req = req_q;

  assign inv.busy = 1'b0;
  assign inv.pending[0] = (|(fetch_valid_q & ~fetch_epoch_q)) || (fill_valid_q && !fill_q.epoch);
  assign inv.pending[1] = (|(fetch_valid_q & fetch_epoch_q)) || (fill_valid_q && fill_q.epoch);

  assign idle = !(|fetch_valid_q) && !fill_valid_q;
endmodule
