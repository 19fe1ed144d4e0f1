// Pending queue of one direction. Requests wait here for a descriptor, an L2 answer, an older
// request of their own ID, or their error response. Age and same-ID matrices are written at
// enqueue, so every pick below is the oldest eligible entry and never passes an older entry
// of its ID. A fill in the current cycle can issue its oldest waiter straight away.
module kt_utlb_queue
  import kt_pkg::*;
  import kt_utlb_pkg::*;
#(
    parameter bit IS_WRITE = 1'b0,
    parameter int PORT = 0,
    parameter int DEPTH = QUEUE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Enqueue from the lookup stage
    input logic push_valid,
    input queue_entry_t push_entry,
    output logic [QUEUE_INDEX_WIDTH:0] free_count,
    output logic [NUM_IDS-1:0] id_busy,
    output logic unresolved,
    output logic empty,

    // Issue toward the downstream register
    input logic [BEAT_POS_WIDTH-1:0] beat_head,
    input logic worder_ready,
    output logic issue_valid,
    output addr_req_t issue_req,
    output logic [PA_WIDTH-1:0] issue_pa,
    output logic [BEAT_POS_WIDTH-1:0] issue_beat_start,
    input logic issue_take,

    // Faulted writes drain their beats
    output logic sink_valid,
    output worder_t sink_order,
    input logic sink_take,
    input logic drained_valid,
    input logic [QUEUE_INDEX_WIDTH-1:0] drained_index,

    // Arrivals
    input logic fill_valid,
    // Waiting requests take a stale answer as well, so the stale flag is not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input fill_t fill,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic fill_prefetch,
    input logic desc_fill_valid,
    input desc_fill_t desc_fill,
    input world_cfg_t [NUM_WORLDS-1:0] cfg_world,

    // Descriptor asks
    output logic ask_valid,
    output logic [SID_WIDTH-1:0] ask_sid,
    output logic ask_world,
    input logic asked_valid,
    input logic [SID_WIDTH-1:0] asked_sid,
    input logic asked_world,

    // Retry through the slot table
    output logic retry_valid,
    output lookup_t retry,
    output logic [QUEUE_INDEX_WIDTH-1:0] retry_index,
    input logic retry_take,
    input logic retry_done,
    input logic [QUEUE_INDEX_WIDTH-1:0] retry_done_index,
    input logic [PEND_TAG_WIDTH-1:0] retry_done_tag,

    // Fault records
    output logic record_valid,
    output fault_rec_t record,
    input logic record_take,

    // Error responses
    input logic [NUM_IDS-1:0] id_quiet,
    output logic error_valid,
    output logic [ID_WIDTH-1:0] error_id,
    output logic [7:0] error_len,
    output logic [QUEUE_INDEX_WIDTH-1:0] error_index,
    input logic error_done,
    input logic [QUEUE_INDEX_WIDTH-1:0] error_done_index,

    // Invalidation
    input logic inv_apply,
    input inv_cmd_t inv_cmd
);

  // Entry fields
  logic [DEPTH-1:0] valid;
  pend_state_e state[DEPTH];
  addr_req_t req[DEPTH];
  desc_set_t set[DEPTH];
  logic [PEND_TAG_WIDTH-1:0] tag[DEPTH];
  logic [BEAT_POS_WIDTH-1:0] beat_start[DEPTH];
  logic [BEAT_POS_WIDTH-1:0] beat_end[DEPTH];
  logic [DEPTH-1:0] no_merge;
  logic [DEPTH-1:0] stale;
  logic [DEPTH-1:0] epoch;
  logic [DEPTH-1:0] asked;
  logic [DEPTH-1:0] picked;
  logic [DEPTH-1:0] record_due;
  logic [DEPTH-1:0] desc_error;
  logic [DEPTH-1:0] sunk;
  logic [DEPTH-1:0] drained;
  logic [DEPTH-1:0] older[DEPTH];
  logic [DEPTH-1:0] same_older[DEPTH];

  // Arrivals, worked out once for the whole queue
  logic [DEPTH-1:0] world;
  logic [DEPTH-1:0] marked;
  logic [DEPTH-1:0] desc_match;
  logic [DEPTH-1:0] desc_hit;
  logic [DEPTH-1:0] desc_refused;
  logic [DEPTH-1:0] fill_hit;
  logic [DEPTH-1:0] fill_allowed;
  logic [DEPTH-1:0] fill_ready;
  logic [DEPTH-1:0] ask_hit;
  logic fill_fault;
  logic [1:0][1:0] fill_access_ok;
  logic desc_fault;
  logic desc_bare;
  desc_set_t desc_set;

  logic [DEPTH-1:0] blocked;
  logic [DEPTH-1:0] in_order;
  logic [DEPTH-1:0] fits;
  logic [DEPTH-1:0] issue_candidates;
  logic [DEPTH-1:0] sink_candidates;
  logic [DEPTH-1:0] error_candidates;
  logic [DEPTH-1:0] record_candidates;
  logic [DEPTH-1:0] retry_candidates;
  logic [DEPTH-1:0] ask_candidates;
  logic [DEPTH-1:0] issue_select;
  logic [DEPTH-1:0] sink_select;
  logic [DEPTH-1:0] error_select;
  logic [DEPTH-1:0] record_select;
  logic [DEPTH-1:0] retry_select;
  logic [DEPTH-1:0] ask_select;
  logic [DEPTH-1:0] leaving;
  logic [DEPTH-1:0] push_onehot;
  logic [QUEUE_INDEX_WIDTH-1:0] push_index;

  // Picked fields. Each consumer reads only part of the request.
  /* verilator lint_off UNUSEDSIGNAL */
  addr_req_t issue_req_picked;
  addr_req_t sink_req;
  addr_req_t error_req;
  addr_req_t record_req;
  addr_req_t retry_req;
  addr_req_t ask_req;
  desc_set_t record_set;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_set_t retry_set;
  queue_entry_t retry_entry;

  function automatic logic [DEPTH-1:0] pick_oldest(logic [DEPTH-1:0] candidates,
                                                   logic [DEPTH-1:0] age[DEPTH]);
    for (int i = 0; i < DEPTH; i++) begin
      pick_oldest[i] = candidates[i] && ((candidates & age[i]) == '0);
    end
  endfunction

  function automatic logic [QUEUE_INDEX_WIDTH-1:0] encode(logic [DEPTH-1:0] onehot);
    encode = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (onehot[i]) encode = encode | QUEUE_INDEX_WIDTH'(i);
    end
  endfunction

  // Status seen by the lookup stage
  always_comb begin
    free_count = '0;
    id_busy = '0;
    for (int i = 0; i < DEPTH; i++) begin
      free_count = free_count + {{QUEUE_INDEX_WIDTH{1'b0}}, !valid[i]};
      if (valid[i]) id_busy[req[i].id] = 1'b1;
    end
  end
  assign unresolved = |(valid & ~sunk);
  assign empty = valid == '0;

  // Fill outcome. The permission check depends on the entry only through AxPROT[2] and
  // AxPROT[0], so it is made once for each of the four values.
  assign fill_fault = fill.fault.cause != FAULT_NONE;
  always_comb begin
    for (int exec = 0; exec < 2; exec++) begin
      for (int priv = 0; priv < 2; priv++) begin
        access_t access;
        access.write = IS_WRITE;
        access.exec = !IS_WRITE && exec[0];
        access.priv = priv[0];
        fill_access_ok[exec][priv] = access_ok(fill.entry.perm, access);
      end
    end
  end

  // Descriptor outcome
  assign desc_fault = desc_fill.error || !desc_fill.set.permitted ||
      !cfg_world[desc_fill.world].enable;
  assign desc_bare = !desc_fill.set.s1_enable && !desc_fill.set.s2_enable;
  assign desc_set = desc_fill.error ? '0 : desc_fill.set;

  // Arrivals per entry
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      world[i] = req[i].prot[1];
      marked[i] = inv_apply && inv_marks_world(inv_cmd, world[i]);
      desc_match[i] = valid[i] && state[i] == STATE_WAIT_DESC && desc_fill_valid &&
          req[i].user == desc_fill.sid && world[i] == desc_fill.world;
      // A stale set serves only requests that were waiting at the apply, and only in the
      // epoch of its fetch, so that nothing a sync no longer waits for can use it. Any other
      // request asks again.
      desc_hit[i] = desc_match[i] &&
          (!desc_fill.stale || ((stale[i] || marked[i]) && epoch[i] == desc_fill.epoch));
      desc_refused[i] = desc_match[i] && !desc_hit[i];
      ask_hit[i] = asked_valid && req[i].user == asked_sid && world[i] == asked_world;
      fill_hit[i] = valid[i] && state[i] == STATE_WAIT_FILL && fill_valid && tag[i] == fill.tag;
      fill_allowed[i] = fill_access_ok[req[i].prot[2]][req[i].prot[0]];
      fill_ready[i] = fill_hit[i] && !fill_fault && fill_allowed[i];
    end
  end

  // Eligibility
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      blocked[i] = (same_older[i] & valid) != '0;
      in_order[i] = (older[i] & valid & ~sunk) == '0;
      fits[i] = (beat_end[i] - beat_head) <= BEAT_POS_WIDTH'(WBUF_BEATS);

      issue_candidates[i] = valid[i] && !blocked[i] && (state[i] == STATE_READY || fill_ready[i]);
      sink_candidates[i] = 1'b0;
      if (IS_WRITE) begin
        issue_candidates[i] = issue_candidates[i] && (in_order[i] || fits[i]) && worder_ready;
        sink_candidates[i] = valid[i] && state[i] == STATE_FAULT && !sunk[i] &&
            (in_order[i] || fits[i]) && worder_ready;
      end
      error_candidates[i] = valid[i] && state[i] == STATE_FAULT && !record_due[i] &&
          !blocked[i] && id_quiet[req[i].id] && (!IS_WRITE || drained[i]);
      record_candidates[i] = valid[i] && state[i] == STATE_FAULT && record_due[i];
      retry_candidates[i] = valid[i] && state[i] == STATE_NEED_L2 && !picked[i];
      ask_candidates[i] = valid[i] && state[i] == STATE_WAIT_DESC && !asked[i];
    end
  end

  assign issue_select = pick_oldest(issue_candidates, older);
  assign sink_select = pick_oldest(sink_candidates, older);
  assign error_select = pick_oldest(error_candidates, older);
  assign record_select = pick_oldest(record_candidates, older);
  assign retry_select = pick_oldest(retry_candidates, older);
  assign ask_select = pick_oldest(ask_candidates, older);

  // Picked fields
  always_comb begin
    issue_req_picked = '0;
    sink_req = '0;
    error_req = '0;
    record_req = '0;
    retry_req = '0;
    ask_req = '0;
    record_set = '0;
    retry_set = '0;
    issue_beat_start = '0;
    sink_order.start = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (issue_select[i]) issue_req_picked = issue_req_picked | req[i];
      if (sink_select[i]) sink_req = sink_req | req[i];
      if (error_select[i]) error_req = error_req | req[i];
      if (record_select[i]) record_req = record_req | req[i];
      if (retry_select[i]) retry_req = retry_req | req[i];
      if (ask_select[i]) ask_req = ask_req | req[i];
      if (record_select[i]) record_set = record_set | set[i];
      if (retry_select[i]) retry_set = retry_set | set[i];
      if (issue_select[i]) issue_beat_start = issue_beat_start | beat_start[i];
      if (sink_select[i]) sink_order.start = sink_order.start | beat_start[i];
    end
  end

  // Issue. An entry filled in this cycle still holds its client address.
  assign issue_valid = issue_candidates != '0;
  assign issue_req = issue_req_picked;
  assign issue_pa = ((issue_select & fill_ready) != '0) ? entry_pa(
      fill.entry, issue_req_picked.addr
  ) : issue_req_picked.addr[PA_WIDTH-1:0];

  // Sink
  assign sink_valid = sink_candidates != '0;
  assign sink_order.beats = BEAT_COUNT_WIDTH'(sink_req.len) + 1'b1;
  assign sink_order.sink = 1'b1;
  assign sink_order.index = encode(sink_select);

  // Errors
  assign error_valid = error_candidates != '0;
  assign error_id = error_req.id;
  assign error_len = IS_WRITE ? '0 : error_req.len;
  assign error_index = encode(error_select);

  // Records
  assign record_valid = record_candidates != '0;
  always_comb begin
    record.world = record_req.prot[1];
    record.cause = ((record_select & desc_error) != '0) ? FAULT_DESC_ACCESS : FAULT_STREAM;
    record.stage = 2'd0;
    record.implicit = 1'b0;
    record.access = make_access(record_req, IS_WRITE);
    record.port = PORT_WIDTH'(PORT);
    record.sid = record_req.user;
    record.addr = record_req.addr;
    record.gpa = '0;
    record.vmid = record_set.vmid;
    record.asid = record_set.asid;
  end

  // Retry and descriptor asks
  always_comb begin
    retry_entry = '0;
    retry_entry.req = retry_req;
    retry_entry.set = retry_set;
    retry_entry.no_merge = (retry_select & no_merge) != '0;
    retry_entry.stale = (retry_select & stale) != '0;
  end
  assign retry_valid = retry_candidates != '0;
  assign retry = make_lookup(retry_entry, IS_WRITE);
  assign retry_index = encode(retry_select);
  assign ask_valid = ask_candidates != '0;
  assign ask_sid = ask_req.user;
  assign ask_world = ask_req.prot[1];

  // Enqueue slot and departures
  always_comb begin
    logic found;
    push_onehot = '0;
    found = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (!found && !valid[i]) begin
        push_onehot[i] = 1'b1;
        found = 1'b1;
      end
    end
    if (!push_valid) push_onehot = '0;
    push_index = encode(push_onehot);

    leaving = '0;
    if (issue_take) leaving = leaving | issue_select;
    if (error_done) leaving[error_done_index] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      for (int i = 0; i < DEPTH; i++) begin
        older[i] <= '0;
        same_older[i] <= '0;
      end
    end else begin
      valid <= (valid & ~leaving) | push_onehot;
      if (push_valid) begin
        for (int i = 0; i < DEPTH; i++) begin
          older[i][push_index] <= 1'b0;
          same_older[i][push_index] <= 1'b0;
        end
        older[push_index] <= valid;
        for (int j = 0; j < DEPTH; j++) begin
          same_older[push_index][j] <= valid[j] && req[j].id == push_entry.req.id;
        end
      end
    end
  end

  // Entry state. Each field has its own writers, and the request fields other than the
  // address are written only at push. Contents matter only while the entry is valid.
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push_onehot[i]) begin
        state[i] <= push_entry.state;
        req[i] <= push_entry.req;
        set[i] <= push_entry.set;
        tag[i] <= push_entry.tag;
        // Reads have no W beats
        beat_start[i] <= IS_WRITE ? push_entry.beat_start : '0;
        beat_end[i] <= IS_WRITE ? push_entry.beat_end : '0;
        no_merge[i] <= push_entry.no_merge;
        stale[i] <= push_entry.stale || (inv_apply && inv_marks_world(
            inv_cmd, push_entry.req.prot[1]
        ));
        epoch[i] <= push_entry.epoch;
        asked[i] <= push_entry.asked || (asked_valid && push_entry.req.user == asked_sid &&
                                         push_entry.req.prot[1] == asked_world);
        picked[i] <= 1'b0;
        record_due[i] <= push_entry.record;
        desc_error[i] <= push_entry.desc_error;
        sunk[i] <= 1'b0;
        drained[i] <= 1'b0;
      end else if (valid[i]) begin
        if (marked[i]) stale[i] <= 1'b1;
        if (desc_refused[i]) asked[i] <= 1'b0;
        if (ask_hit[i]) asked[i] <= 1'b1;

        // Descriptor set arrives
        if (desc_hit[i]) begin
          set[i] <= desc_set;
          no_merge[i] <= 1'b0;
          picked[i] <= 1'b0;
          stale[i] <= marked[i] || desc_fill.stale;
          record_due[i] <= desc_fault;
          desc_error[i] <= desc_fill.error;
          if (desc_fault) state[i] <= STATE_FAULT;
          else if (desc_bare) state[i] <= req[i].addr[VA_WIDTH-1] ? STATE_FAULT : STATE_READY;
          else state[i] <= STATE_NEED_L2;
        end

        // L2 answer. A prefetch fault is silent, so the demand requests on it ask again.
        if (fill_hit[i]) begin
          if (fill_fault && fill_prefetch) begin
            state[i] <= STATE_NEED_L2;
            no_merge[i] <= 1'b0;
            picked[i] <= 1'b0;
          end else if (fill_fault) begin
            state[i] <= STATE_FAULT;
            record_due[i] <= 1'b0;
          end else if (fill_allowed[i]) begin
            state[i] <= STATE_READY;
            req[i].addr <= {1'b0, entry_pa(fill.entry, req[i].addr)};
          end else begin
            state[i] <= STATE_NEED_L2;
            no_merge[i] <= 1'b1;
            picked[i] <= 1'b0;
          end
        end

        // Slot table
        if (retry_take && retry_select[i]) picked[i] <= 1'b1;
        if (state[i] == STATE_NEED_L2 && retry_done &&
            retry_done_index == QUEUE_INDEX_WIDTH'(i)) begin
          state[i] <= STATE_WAIT_FILL;
          tag[i] <= retry_done_tag;
          picked[i] <= 1'b0;
        end

        // Fault handling
        if (record_take && record_select[i]) record_due[i] <= 1'b0;
        if (sink_take && sink_select[i]) sunk[i] <= 1'b1;
        if (state[i] == STATE_FAULT && drained_valid && drained_index == QUEUE_INDEX_WIDTH'(i)) begin
          drained[i] <= 1'b1;
        end
      end
    end
  end
endmodule
