// Pending queue of one direction. Requests wait here for a descriptor, an L2 answer, an older
// request of their own ID, or their error response. Age and same-ID matrices are written at
// enqueue, so every pick below is the oldest eligible entry and never passes an older entry
// of its ID. A fill in the current cycle can issue its oldest waiter straight away.
module kt_utlb_queue
  import kt_pkg::*;
  import kt_utlb_pkg::*;
#(
    parameter bit IS_WRITE = 1'b0,
    parameter int PORT = 0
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
    input fill_t fill,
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

  queue_entry_t entries[QUEUE_DEPTH];
  queue_entry_t next_entries[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] valid;
  logic [QUEUE_DEPTH-1:0] older[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] same_older[QUEUE_DEPTH];

  logic [QUEUE_DEPTH-1:0] sunk;
  logic [QUEUE_DEPTH-1:0] blocked;
  logic [QUEUE_DEPTH-1:0] in_order;
  logic [QUEUE_DEPTH-1:0] fits;
  logic [QUEUE_DEPTH-1:0] fill_ready;
  logic [QUEUE_DEPTH-1:0] issue_candidates;
  logic [QUEUE_DEPTH-1:0] sink_candidates;
  logic [QUEUE_DEPTH-1:0] error_candidates;
  logic [QUEUE_DEPTH-1:0] record_candidates;
  logic [QUEUE_DEPTH-1:0] retry_candidates;
  logic [QUEUE_DEPTH-1:0] ask_candidates;
  logic [QUEUE_DEPTH-1:0] issue_select;
  logic [QUEUE_DEPTH-1:0] sink_select;
  logic [QUEUE_DEPTH-1:0] error_select;
  logic [QUEUE_DEPTH-1:0] record_select;
  logic [QUEUE_DEPTH-1:0] retry_select;
  logic [QUEUE_DEPTH-1:0] ask_select;
  logic [QUEUE_DEPTH-1:0] leaving;
  logic [QUEUE_DEPTH-1:0] push_onehot;
  logic [QUEUE_INDEX_WIDTH-1:0] push_index;

  // Each pick feeds only the fields its consumer needs
  /* verilator lint_off UNUSEDSIGNAL */
  queue_entry_t issue_entry;
  queue_entry_t sink_entry;
  queue_entry_t error_entry;
  queue_entry_t record_entry;
  queue_entry_t retry_entry;
  queue_entry_t ask_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [QUEUE_DEPTH-1:0] pick_oldest(logic [QUEUE_DEPTH-1:0] candidates,
                                                         logic [QUEUE_DEPTH-1:0] age[QUEUE_DEPTH]);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      pick_oldest[i] = candidates[i] && ((candidates & age[i]) == '0);
    end
  endfunction

  function automatic logic [QUEUE_INDEX_WIDTH-1:0] encode(logic [QUEUE_DEPTH-1:0] onehot);
    encode = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (onehot[i]) encode = encode | QUEUE_INDEX_WIDTH'(i);
    end
  endfunction

  function automatic queue_entry_t select_entry(logic [QUEUE_DEPTH-1:0] onehot,
                                                queue_entry_t table_entries[QUEUE_DEPTH]);
    select_entry = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (onehot[i]) select_entry = select_entry | table_entries[i];
    end
  endfunction

  // Status seen by the lookup stage
  always_comb begin
    free_count = '0;
    id_busy = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      free_count = free_count + {{QUEUE_INDEX_WIDTH{1'b0}}, !valid[i]};
      if (valid[i]) id_busy[entries[i].req.id] = 1'b1;
      sunk[i] = entries[i].sunk;
    end
  end
  assign unresolved = |(valid & ~sunk);
  assign empty = valid == '0;

  // Eligibility
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      queue_entry_t filled;
      /* verilator lint_on UNUSEDSIGNAL */
      blocked[i] = (same_older[i] & valid) != '0;
      in_order[i] = (older[i] & valid & ~sunk) == '0;
      fits[i] = (entries[i].beat_end - beat_head) <= BEAT_POS_WIDTH'(WBUF_BEATS);
      filled = apply_fill(entries[i], fill, fill_prefetch, IS_WRITE);
      fill_ready[i] = valid[i] && entries[i].state == STATE_WAIT_FILL && fill_valid &&
          entries[i].tag == fill.tag && filled.state == STATE_READY;

      issue_candidates[i] = valid[i] && !blocked[i] &&
          (entries[i].state == STATE_READY || fill_ready[i]);
      sink_candidates[i] = 1'b0;
      if (IS_WRITE) begin
        issue_candidates[i] = issue_candidates[i] && (in_order[i] || fits[i]) && worder_ready;
        sink_candidates[i] = valid[i] && entries[i].state == STATE_FAULT && !entries[i].sunk &&
            (in_order[i] || fits[i]) && worder_ready;
      end
      error_candidates[i] = valid[i] && entries[i].state == STATE_FAULT && !entries[i].record &&
          !blocked[i] && id_quiet[entries[i].req.id] && (!IS_WRITE || entries[i].drained);
      record_candidates[i] = valid[i] && entries[i].state == STATE_FAULT && entries[i].record;
      retry_candidates[i] = valid[i] && entries[i].state == STATE_NEED_L2 && !entries[i].picked;
      ask_candidates[i] = valid[i] && entries[i].state == STATE_WAIT_DESC && !entries[i].asked;
    end
  end

  assign issue_select = pick_oldest(issue_candidates, older);
  assign sink_select = pick_oldest(sink_candidates, older);
  assign error_select = pick_oldest(error_candidates, older);
  assign record_select = pick_oldest(record_candidates, older);
  assign retry_select = pick_oldest(retry_candidates, older);
  assign ask_select = pick_oldest(ask_candidates, older);

  assign issue_entry = select_entry(issue_select, entries);
  assign sink_entry = select_entry(sink_select, entries);
  assign error_entry = select_entry(error_select, entries);
  assign record_entry = select_entry(record_select, entries);
  assign retry_entry = select_entry(retry_select, entries);
  assign ask_entry = select_entry(ask_select, entries);

  // Issue
  assign issue_valid = issue_candidates != '0;
  assign issue_req = issue_entry.req;
  assign issue_pa = ((issue_select & fill_ready) != '0) ? entry_pa(
      fill.entry, issue_entry.req.addr
  ) : issue_entry.pa;
  assign issue_beat_start = issue_entry.beat_start;

  // Sink
  assign sink_valid = sink_candidates != '0;
  assign sink_order.start = sink_entry.beat_start;
  assign sink_order.beats = BEAT_COUNT_WIDTH'(sink_entry.req.len) + 1'b1;
  assign sink_order.sink = 1'b1;
  assign sink_order.index = encode(sink_select);

  // Errors
  assign error_valid = error_candidates != '0;
  assign error_id = error_entry.req.id;
  assign error_len = error_entry.req.len;
  assign error_index = encode(error_select);

  // Records
  assign record_valid = record_candidates != '0;
  always_comb begin
    record.world = record_entry.req.prot[1];
    record.cause = record_entry.desc_error ? FAULT_DESC_ACCESS : FAULT_STREAM;
    record.stage = 2'd0;
    record.implicit = 1'b0;
    record.access = make_access(record_entry.req, IS_WRITE);
    record.port = PORT_WIDTH'(PORT);
    record.sid = record_entry.req.user;
    record.addr = record_entry.req.addr;
    record.gpa = '0;
    record.vmid = record_entry.set.vmid;
    record.asid = record_entry.set.asid;
  end

  // Retry and descriptor asks
  assign retry_valid = retry_candidates != '0;
  assign retry = make_lookup(retry_entry, IS_WRITE);
  assign retry_index = encode(retry_select);
  assign ask_valid = ask_candidates != '0;
  assign ask_sid = ask_entry.req.user;
  assign ask_world = ask_entry.req.prot[1];

  // Entry updates
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      logic world;
      logic stale_now;
      logic desc_match;
      world = entries[i].req.prot[1];
      stale_now = inv_apply && inv_marks_world(inv_cmd, world);
      desc_match = entries[i].req.user == desc_fill.sid && world == desc_fill.world;
      next_entries[i] = entries[i];
      if (stale_now) next_entries[i].stale = 1'b1;

      case (entries[i].state)
        STATE_WAIT_DESC: begin
          if (asked_valid && entries[i].req.user == asked_sid && world == asked_world) begin
            next_entries[i].asked = 1'b1;
          end
          if (desc_fill_valid && desc_match) begin
            next_entries[i] =
                apply_desc(entries[i], desc_fill.error, desc_fill.set, cfg_world[world].enable);
            next_entries[i].stale = stale_now;
          end
        end
        STATE_WAIT_FILL: begin
          if (fill_valid && entries[i].tag == fill.tag) begin
            next_entries[i] = apply_fill(next_entries[i], fill, fill_prefetch, IS_WRITE);
          end
        end
        STATE_NEED_L2: begin
          if (retry_take && retry_select[i]) next_entries[i].picked = 1'b1;
          if (retry_done && retry_done_index == QUEUE_INDEX_WIDTH'(i)) begin
            next_entries[i].state = STATE_WAIT_FILL;
            next_entries[i].tag = retry_done_tag;
            next_entries[i].picked = 1'b0;
          end
        end
        STATE_FAULT: begin
          if (record_take && record_select[i]) next_entries[i].record = 1'b0;
          if (sink_take && sink_select[i]) next_entries[i].sunk = 1'b1;
          if (drained_valid && drained_index == QUEUE_INDEX_WIDTH'(i)) begin
            next_entries[i].drained = 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // Enqueue slot and departures
  always_comb begin
    logic found;
    push_onehot = '0;
    found = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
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
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        older[i] <= '0;
        same_older[i] <= '0;
      end
    end else begin
      valid <= (valid & ~leaving) | push_onehot;
      if (push_valid) begin
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          older[i][push_index] <= 1'b0;
          same_older[i][push_index] <= 1'b0;
        end
        older[push_index] <= valid;
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          same_older[push_index][j] <= valid[j] && entries[j].req.id == push_entry.req.id;
        end
      end
    end
  end

  // Entry contents, meaningful only while the entry is valid
  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (push_onehot[i]) begin
        entries[i] <= push_entry;
        if (asked_valid && push_entry.req.user == asked_sid &&
            push_entry.req.prot[1] == asked_world) begin
          entries[i].asked <= 1'b1;
        end
        if (inv_apply && inv_marks_world(inv_cmd, push_entry.req.prot[1])) begin
          entries[i].stale <= 1'b1;
        end
      end else if (valid[i]) begin
        entries[i] <= next_entries[i];
      end
    end
  end
endmodule
