// Request pipeline of one direction. Cycle 0 matches the stream against the descriptor table
// and the page against every entry. Cycle 1 compares the context, picks the hit and either
// registers the translated request downstream or queues it. Per-ID and per-epoch counters
// follow every accepted request until its last response beat is taken by the client.
module kt_utlb_pipe
  import kt_pkg::*;
  import kt_utlb_pkg::*;
#(
    parameter bit IS_WRITE = 1'b0,
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // Client address channel
    input logic in_valid,
    output logic in_ready,
    input addr_req_t in_req,

    // Downstream address channel
    output logic out_valid,
    input logic out_ready,
    output addr_req_t out_req,

    // Descriptor table and arrivals
    input ctx_entry_t [CTX_ENTRIES-1:0] desc_entries,
    input logic desc_fill_valid,
    input desc_fill_t desc_fill,
    output logic [SID_WIDTH-1:0] s1_sid,
    output logic s1_world,
    input logic desc_known,
    output logic ask_valid,
    output logic [SID_WIDTH-1:0] ask_sid,
    output logic ask_world,
    input logic asked_valid,
    input logic [SID_WIDTH-1:0] asked_sid,
    input logic asked_world,

    // Micro-TLB lookup port
    output logic [VPN_WIDTH-1:0] lookup_vpn,
    input logic [UTLB_ENTRIES-1:0] lookup_match,
    output logic [UTLB_ENTRIES-1:0] lookup_match_q,
    output ctx_t lookup_ctx,
    input logic [UTLB_ENTRIES-1:0] lookup_hits,
    input entry_t lookup_entry,
    input logic lookup_used,
    output logic lookup_touch,

    // Slot table
    output logic miss_valid,
    output lookup_t miss,
    input logic miss_join,
    input logic miss_alloc,
    input logic [PEND_TAG_WIDTH-1:0] miss_tag,
    input logic miss_filled,
    input logic fill_valid,
    input fill_t fill,
    input logic fill_prefetch,
    output logic retry_valid,
    output lookup_t retry,
    output logic [QUEUE_INDEX_WIDTH-1:0] retry_index,
    input logic retry_take,
    input logic retry_done,
    input logic [QUEUE_INDEX_WIDTH-1:0] retry_done_index,
    input logic [PEND_TAG_WIDTH-1:0] retry_done_tag,

    // Next-page prefetch
    output logic prefetch_valid,
    output prefetch_t prefetch,
    input logic prefetch_accept,

    // W order (writes only)
    input logic [BEAT_POS_WIDTH-1:0] beat_pos,
    input logic [BEAT_POS_WIDTH-1:0] beat_head,
    input logic worder_ready,
    output logic worder_valid,
    output worder_t worder,
    input logic drained_valid,
    input logic [QUEUE_INDEX_WIDTH-1:0] drained_index,

    // Fault records and error responses
    output logic record_valid,
    output fault_rec_t record,
    input logic record_take,
    output logic error_valid,
    output logic [ID_WIDTH-1:0] error_id,
    output logic [7:0] error_len,
    output logic [QUEUE_INDEX_WIDTH-1:0] error_index,
    input logic error_done,
    input logic [QUEUE_INDEX_WIDTH-1:0] error_done_index,

    // Last response beat taken by the client
    input logic done_valid,
    input logic [ID_WIDTH-1:0] done_id,
    input logic done_error,

    // Configuration and invalidation
    input world_cfg_t [NUM_WORLDS-1:0] cfg_world,
    input logic inv_apply,
    input inv_cmd_t inv_cmd,
    input logic inv_epoch,
    output logic [1:0] pending,
    output logic idle
);

  // Cycle 0
  logic accept;
  logic in_world;
  logic [CTX_ENTRIES-1:0] slot_hit;
  desc_set_t slot_set;
  logic fill_bypass;
  desc_status_e status0;
  desc_set_t set0;

  // Cycle 1 registers
  logic s1_valid;
  addr_req_t s1_req;
  desc_set_t s1_set;
  desc_status_e s1_status;
  logic [UTLB_ENTRIES-1:0] s1_match;
  logic s1_stale;
  logic s1_epoch;
  logic [BEAT_POS_WIDTH-1:0] s1_beat_start;
  logic [BEAT_POS_WIDTH-1:0] s1_beat_end;

  // Cycle 1 decision
  access_t s1_access;
  logic late_desc;
  logic late_stale;
  logic world_enabled;
  logic tlb_hit;
  logic hit_allowed;
  logic prefetch_wanted;
  queue_entry_t s1_base;
  queue_entry_t s1_desc;
  logic s1_lookup;
  queue_entry_t s1_entry;
  logic s1_hit_ready;
  logic s1_direct;
  logic s1_push;

  // Queue
  logic [QUEUE_INDEX_WIDTH:0] free_count;
  logic [NUM_IDS-1:0] id_busy;
  logic unresolved;
  logic queue_empty;
  logic queue_issue_valid;
  addr_req_t queue_issue_req;
  logic [PA_WIDTH-1:0] queue_issue_pa;
  logic [BEAT_POS_WIDTH-1:0] queue_issue_beat_start;
  logic queue_issue_take;
  logic sink_valid;
  worder_t sink_order;
  logic sink_take;
  logic [NUM_IDS-1:0] id_quiet;

  // Downstream register
  logic out_load;
  logic out_valid_q;
  logic s1_fits;
  logic issued;
  logic [ID_WIDTH-1:0] issued_id;

  // Counters
  // Packed, because Yosys turns an unpacked array with a loop reset into a memory and
  // then loses the reset of some of its words
  logic [NUM_IDS-1:0][1:0][COUNT_WIDTH-1:0] epoch_count;
  logic [NUM_IDS-1:0][COUNT_WIDTH-1:0] down_count;
  logic [COUNT_WIDTH:0] outstanding;
  logic done_epoch;
  logic [1:0] count_up[NUM_IDS];
  logic [1:0] count_down[NUM_IDS];
  logic [NUM_IDS-1:0] down_up;
  logic [NUM_IDS-1:0] down_down;

  assign accept   = in_valid && in_ready;
  assign in_world = in_req.prot[1];

  // Descriptor match
  always_comb begin
    slot_set = '0;
    for (int i = 0; i < CTX_ENTRIES; i++) begin
      slot_hit[i] = desc_entries[i].valid && desc_entries[i].sid == in_req.user &&
          desc_entries[i].set[in_world].loaded;
      if (slot_hit[i]) slot_set = slot_set | desc_entries[i].set[in_world];
    end
  end

  // A set arriving this cycle is newer than any cached copy. A stale one is left to the
  // requests that waited for it.
  assign fill_bypass = desc_fill_valid && !desc_fill.stale && desc_fill.sid == in_req.user &&
      desc_fill.world == in_world;

  always_comb begin
    if (fill_bypass) begin
      status0 = desc_fill.error ? DESC_READ_ERROR : DESC_FOUND;
      set0 = desc_fill.error ? '0 : desc_fill.set;
    end else if (slot_hit != '0) begin
      status0 = DESC_FOUND;
      set0 = slot_set;
    end else begin
      status0 = DESC_MISSING;
      set0 = '0;
    end
  end

  assign lookup_vpn = addr_vpn(in_req.addr);

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= accept;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_req <= in_req;
      s1_set <= set0;
      s1_status <= status0;
      s1_match <= lookup_match;
      s1_stale <= inv_apply && inv_marks_world(inv_cmd, in_world);
      s1_epoch <= inv_epoch;
      s1_beat_start <= IS_WRITE ? beat_pos : '0;
      s1_beat_end <= IS_WRITE ? beat_pos + BEAT_POS_WIDTH'(in_req.len) + 1'b1 : '0;
    end
  end

  // Cycle 1: hit, miss, fault or wait
  assign s1_sid = s1_req.user;
  assign s1_world = s1_req.prot[1];
  assign s1_access = make_access(s1_req, IS_WRITE);
  assign lookup_match_q = s1_match;
  assign lookup_ctx = make_ctx(s1_set, s1_world);
  assign late_desc = s1_status == DESC_MISSING && desc_fill_valid && !desc_fill.stale &&
      desc_fill.sid == s1_sid && desc_fill.world == s1_world;
  assign late_stale = s1_status == DESC_MISSING && desc_fill_valid && desc_fill.stale &&
      desc_fill.sid == s1_sid && desc_fill.world == s1_world;
  assign world_enabled = cfg_world[s1_world].enable;
  assign tlb_hit = lookup_hits != '0;
  assign hit_allowed = access_ok(lookup_entry.perm, s1_access);

  always_comb begin
    s1_base = '0;
    s1_base.req = s1_req;
    s1_base.set = s1_set;
    s1_base.stale = s1_stale;
    s1_base.epoch = s1_epoch;
    s1_base.beat_start = s1_beat_start;
    s1_base.beat_end = s1_beat_end;
  end

  // Descriptor outcome, before the micro-TLB result
  always_comb begin
    if (s1_status == DESC_MISSING) begin
      if (late_desc) begin
        s1_desc =
            apply_desc(s1_base, desc_fill.error, desc_fill.set, cfg_world[desc_fill.world].enable);
      end else begin
        s1_desc = s1_base;
        // The queue does not see a set in the push cycle, so a request that lets a stale
        // answer go by asks again rather than wait for an ask that has just been answered.
        s1_desc.state = STATE_WAIT_DESC;
        s1_desc.asked = desc_known && !late_stale;
      end
    end else begin
      s1_desc = apply_desc(s1_base, s1_status == DESC_READ_ERROR, s1_set, world_enabled);
    end
  end

  // A descriptor found in cycle 0 and a translating stream need the micro-TLB
  assign s1_lookup = s1_status != DESC_MISSING && s1_desc.state == STATE_NEED_L2;
  assign miss_valid = s1_valid && s1_lookup && !tlb_hit;
  assign prefetch_wanted = s1_lookup && tlb_hit && hit_allowed && !lookup_used &&
      s1_set.prefetch_enable && cfg_world[s1_world].prefetch_enable;

  always_comb begin
    s1_entry = s1_desc;
    if (s1_lookup) begin
      if (tlb_hit && hit_allowed) begin
        s1_entry.state = STATE_READY;
        s1_entry.req.addr = {1'b0, entry_pa(lookup_entry, s1_req.addr)};
      end else if (tlb_hit) begin
        s1_entry.no_merge = 1'b1;
      end else if (miss_join && miss_filled) begin
        s1_entry.state = STATE_WAIT_FILL;
        s1_entry.tag = miss_tag;
        s1_entry = apply_fill(s1_entry, fill, fill_prefetch, IS_WRITE);
      end else if (miss_join || miss_alloc) begin
        s1_entry.state = STATE_WAIT_FILL;
        s1_entry.tag   = miss_tag;
      end
    end
  end

  // Only a hit or a bare stream issues straight from cycle 1. A request that met its page in
  // the fill cycle is queued as translated, which keeps the slot table off the issue path.
  assign s1_hit_ready = s1_lookup ? (tlb_hit && hit_allowed) : s1_desc.state == STATE_READY;

  // Slot table request for a plain miss
  always_comb begin
    miss = make_lookup(s1_base, IS_WRITE);
    miss.no_merge = 1'b0;
  end

  // Prefetch of the next page on first use
  assign prefetch_valid = s1_valid && prefetch_wanted;
  // The hit entry's page under its own size is the request's page
  assign prefetch.vpn = addr_vpn(s1_req.addr);
  assign prefetch.size = lookup_entry.size;
  assign prefetch.distance = s1_set.prefetch_distance;
  assign prefetch.ctx = lookup_ctx;
  assign prefetch.s1_root = s1_set.s1_root;
  assign prefetch.s2_root = s1_set.s2_root;
  assign prefetch.sid = s1_sid;
  assign lookup_touch = s1_valid && s1_lookup && tlb_hit && hit_allowed &&
      (!prefetch_wanted || prefetch_accept);

  // Issue: the queue goes ahead of new hits
  assign out_load = !out_valid_q || out_ready;
  assign queue_issue_take = queue_issue_valid && out_load;
  assign s1_fits = (s1_beat_end - beat_head) <= BEAT_POS_WIDTH'(WBUF_BEATS);
  assign s1_direct = s1_valid && s1_hit_ready && !id_busy[s1_req.id] && out_load &&
      !queue_issue_valid && (!IS_WRITE || ((!unresolved || s1_fits) && worder_ready));
  assign s1_push = s1_valid && !s1_direct;
  assign sink_take = IS_WRITE && sink_valid && !queue_issue_take && !s1_direct;

  // W order push
  always_comb begin
    worder = sink_order;
    worder_valid = 1'b0;
    if (IS_WRITE) begin
      if (queue_issue_take) begin
        worder_valid = 1'b1;
        worder.start = queue_issue_beat_start;
        worder.beats = BEAT_COUNT_WIDTH'(queue_issue_req.len) + 1'b1;
        worder.sink  = 1'b0;
        worder.index = '0;
      end else if (s1_direct) begin
        worder_valid = 1'b1;
        worder.start = s1_beat_start;
        worder.beats = BEAT_COUNT_WIDTH'(s1_req.len) + 1'b1;
        worder.sink  = 1'b0;
        worder.index = '0;
      end else if (sink_take) begin
        worder_valid = 1'b1;
      end
    end
  end

  // Downstream register
  assign issued = queue_issue_take || s1_direct;
  assign issued_id = queue_issue_take ? queue_issue_req.id : s1_req.id;

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid_q <= 1'b0;
    else if (out_load) out_valid_q <= queue_issue_valid || s1_direct;
  end

  always_ff @(posedge clk) begin
    if (queue_issue_take) begin
      out_req <= queue_issue_req;
      out_req.addr <= {1'b0, queue_issue_pa};
    end else if (s1_direct) begin
      out_req <= s1_req;
      out_req.addr <= s1_entry.req.addr;
    end
  end

  assign out_valid = rst_n && out_valid_q;

  kt_utlb_queue #(
      .IS_WRITE(IS_WRITE),
      .PORT(PORT)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(s1_push),
      .push_entry(s1_entry),
      .free_count(free_count),
      .id_busy(id_busy),
      .unresolved(unresolved),
      .empty(queue_empty),
      .beat_head(beat_head),
      .worder_ready(worder_ready),
      .issue_valid(queue_issue_valid),
      .issue_req(queue_issue_req),
      .issue_pa(queue_issue_pa),
      .issue_beat_start(queue_issue_beat_start),
      .issue_take(queue_issue_take),
      .sink_valid(sink_valid),
      .sink_order(sink_order),
      .sink_take(sink_take),
      .drained_valid(drained_valid),
      .drained_index(drained_index),
      .fill_valid(fill_valid),
      .fill(fill),
      .fill_prefetch(fill_prefetch),
      .desc_fill_valid(desc_fill_valid),
      .desc_fill(desc_fill),
      .cfg_world(cfg_world),
      .ask_valid(ask_valid),
      .ask_sid(ask_sid),
      .ask_world(ask_world),
      .asked_valid(asked_valid),
      .asked_sid(asked_sid),
      .asked_world(asked_world),
      .retry_valid(retry_valid),
      .retry(retry),
      .retry_index(retry_index),
      .retry_take(retry_take),
      .retry_done(retry_done),
      .retry_done_index(retry_done_index),
      .retry_done_tag(retry_done_tag),
      .record_valid(record_valid),
      .record(record),
      .record_take(record_take),
      .id_quiet(id_quiet),
      .error_valid(error_valid),
      .error_id(error_id),
      .error_len(error_len),
      .error_index(error_index),
      .error_done(error_done),
      .error_done_index(error_done_index),
      .inv_apply(inv_apply),
      .inv_cmd(inv_cmd)
  );

  // Client backpressure. The cycle-1 request always finds a queue entry, so the lookup
  // stage never stalls and ready depends on registers only.
  assign in_ready = rst_n && (free_count > {{QUEUE_INDEX_WIDTH{1'b0}}, s1_valid}) &&
      (outstanding < (COUNT_WIDTH + 1)'(OUTSTANDING_MAX));

  // Responses of one ID complete in order, and the previous epoch drains before the
  // epoch bit comes back to it, so a completion belongs to the older epoch while that
  // one still has requests of its ID.
  assign done_epoch = (epoch_count[done_id][!inv_epoch] != '0) ? !inv_epoch : inv_epoch;

  // Counter events by ID and epoch
  always_comb begin
    for (int id = 0; id < NUM_IDS; id++) begin
      for (int e = 0; e < 2; e++) begin
        count_up[id][e]   = accept && in_req.id == ID_WIDTH'(id) && inv_epoch == e[0];
        count_down[id][e] = done_valid && done_id == ID_WIDTH'(id) && done_epoch == e[0];
      end
      down_up[id]   = issued && issued_id == ID_WIDTH'(id);
      down_down[id] = done_valid && !done_error && done_id == ID_WIDTH'(id);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      epoch_count <= '0;
      down_count  <= '0;
    end else begin
      if (accept && !done_valid) outstanding <= outstanding + 1'b1;
      else if (!accept && done_valid) outstanding <= outstanding - 1'b1;
      for (int id = 0; id < NUM_IDS; id++) begin
        for (int e = 0; e < 2; e++) begin
          if (count_up[id][e] && !count_down[id][e]) begin
            epoch_count[id][e] <= epoch_count[id][e] + 1'b1;
          end else if (!count_up[id][e] && count_down[id][e]) begin
            epoch_count[id][e] <= epoch_count[id][e] - 1'b1;
          end
        end
        if (down_up[id] && !down_down[id]) down_count[id] <= down_count[id] + 1'b1;
        else if (!down_up[id] && down_down[id]) down_count[id] <= down_count[id] - 1'b1;
      end
    end
  end

  always_comb begin
    pending = '0;
    for (int id = 0; id < NUM_IDS; id++) begin
      id_quiet[id] = down_count[id] == '0;
      if (epoch_count[id][0] != '0) pending[0] = 1'b1;
      if (epoch_count[id][1] != '0) pending[1] = 1'b1;
    end
  end

  assign idle = !s1_valid && queue_empty && !out_valid_q && outstanding == '0;
endmodule
