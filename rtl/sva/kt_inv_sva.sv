// Bound checker for kt_inv
module kt_inv_sva
  import kt_pkg::*;
#(
    parameter int CONSUMERS = 7,
    parameter int COUNT_WIDTH = $clog2(CMDQ_DEPTH + 1),
    parameter int DRAIN_COUNT_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input inv_cmd_t cmd,
    input logic [NUM_WORLDS-1:0][COUNT_WIDTH-1:0] free,
    input logic [NUM_WORLDS-1:0][COUNT_WIDTH-1:0] count,
    input logic [NUM_WORLDS-1:0] push,
    input logic [NUM_WORLDS-1:0] flush,
    input logic [NUM_WORLDS-1:0] pop,
    input logic [NUM_WORLDS-1:0] slot_sent,
    input logic flush_now,
    input logic send_valid,
    input logic send_ready,
    input inv_cmd_t send_cmd,
    input logic take_valid,
    input logic take_ready,
    input logic apply_next,
    input inv_cmd_t apply_cmd_next,
    input logic drain_start_next,
    input logic apply,
    input inv_cmd_t apply_cmd,
    input logic drain_start,
    input logic idle,
    input logic epoch,
    input logic [CONSUMERS-1:0][1:0] pending,
    input logic [CONSUMERS-1:0] busy,
    input logic [DRAIN_COUNT_WIDTH-1:0] waiting,
    input logic [DRAIN_COUNT_WIDTH-1:0] active
);
  logic is_flush;
  logic entering_clear;
  logic send_fire;
  logic take_fire;

  always_comb begin
    is_flush = cmd.op == CMD_INV_WORLD || cmd.op == CMD_INV_ALL;
    entering_clear = 1'b1;
    for (int unit = 0; unit < CONSUMERS; unit++) begin
      if (pending[unit][!epoch]) entering_clear = 1'b0;
    end
    send_fire = send_valid && send_ready;
    take_fire = take_valid && take_ready;
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apply && !send_valid && !take_ready);

  a_reset_clears_broadcast :
  assert property (@(posedge clk) !rst_n |=> !apply && !drain_start);

  // Commands from the registers
  a_command_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd.op >= CMD_INV_S1_ADDR && cmd.op <= CMD_SYNC &&
      !(cmd.op == CMD_INV_ALL && cmd.world == WORLD_NORMAL));

  a_command_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !is_flush |-> free[cmd.world] != '0);

  // Queues
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      count[0] <= COUNT_WIDTH'(CMDQ_DEPTH) && count[1] <= COUNT_WIDTH'(CMDQ_DEPTH));

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push[0] |-> count[0] < COUNT_WIDTH'(CMDQ_DEPTH)) and
      (push[1] |-> count[1] < COUNT_WIDTH'(CMDQ_DEPTH)));

  a_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush != '0 |-> push == '0 && pop == '0 && slot_sent == '0);

  // One action per cycle, and a flush goes first in the cycle after its write
  a_one_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({flush_now, send_fire, take_fire}));

  a_flush_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && is_flush |=> apply_next && apply_cmd_next.op == $past(
      cmd.op
  ) && apply_cmd_next.world == $past(
      cmd.world
  ));

  // Broadcast register
  a_apply_one_late :
  assert property (@(posedge clk) disable iff (!rst_n) apply_next |=> apply && apply_cmd == $past(
      apply_cmd_next
  ));

  a_no_apply_unchosen :
  assert property (@(posedge clk) disable iff (!rst_n) !apply_next |=> !apply);

  a_drain_start_one_late :
  assert property (@(posedge clk) disable iff (!rst_n) drain_start_next |=> drain_start);

  a_no_drain_start_unchosen :
  assert property (@(posedge clk) disable iff (!rst_n) !drain_start_next |=> !drain_start);

  a_apply_apart_from_drain_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(apply && drain_start));

  a_busy_until_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n) apply || drain_start |-> !idle);

  a_no_offer_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_now |-> !send_valid && !take_ready);

  // Offers
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid && !send_ready && !(cmd_valid && is_flush) |=> send_valid && $stable(
      send_cmd
  ));

  // Epoch
  a_epoch_enters_empty :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && epoch != $past(
      epoch
  ) |-> $past(
      entering_clear
  ));

  a_drain_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (DRAIN_COUNT_WIDTH + 1)'(waiting) + (DRAIN_COUNT_WIDTH + 1)'(active) <
      (DRAIN_COUNT_WIDTH + 1)'(2 ** DRAIN_COUNT_WIDTH));
  // Reference of the queues and flush slots
  logic model_written;
  inv_cmd_t model_written_cmd;
  logic [NUM_WORLDS-1:0] model_written_queued;
  inv_cmd_t [NUM_WORLDS-1:0][CMDQ_DEPTH-1:0] model_entries;
  logic [NUM_WORLDS-1:0][COUNT_WIDTH-1:0] model_count;
  logic [NUM_WORLDS-1:0] model_slot;
  logic [NUM_WORLDS-1:0] model_slot_all;
  logic send_flush;
  logic written_flush;

  kt_inv_queue_ref u_model (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd(cmd),
      .send_fire(send_fire),
      .send_cmd(send_cmd),
      .written_valid(model_written),
      .written_cmd(model_written_cmd),
      .written_queued(model_written_queued),
      .entries(model_entries),
      .count(model_count),
      .slot(model_slot),
      .slot_all(model_slot_all)
  );

  assign send_flush = send_cmd.op == CMD_INV_WORLD || send_cmd.op == CMD_INV_ALL;
  assign written_flush = model_written &&
      (model_written_cmd.op == CMD_INV_WORLD || model_written_cmd.op == CMD_INV_ALL);

  // Each bank's commands leave once and in order, a flush retires exactly the
  // queued invalidations of its bank, and the free count matches the entries
  for (genvar bank = 0; bank < NUM_WORLDS; bank++) begin : g_bank
    a_head_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        send_fire && send_cmd.world == 1'(bank) && !send_flush |->
        model_count[bank] != '0 && send_cmd == model_entries[bank][0]);

    a_flush_message_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        send_fire && send_cmd.world == 1'(bank) && send_flush |->
        model_slot[bank] && send_cmd.op == (model_slot_all[bank] ? CMD_INV_ALL : CMD_INV_WORLD));

    a_free_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        free[bank] == COUNT_WIDTH'(CMDQ_DEPTH) - model_count[bank] -
        COUNT_WIDTH'(model_written_queued[bank]));

    a_entries_fit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (COUNT_WIDTH + 1)'(model_count[bank]) + (COUNT_WIDTH + 1)'(model_written_queued[bank]) <=
        (COUNT_WIDTH + 1)'(CMDQ_DEPTH));
  end

  a_flush_slot_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_slot != '0 && send_valid |-> send_flush);

  a_offer_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid == (!written_flush && (model_slot != '0 || model_count != '0)));

  // Rules the drain relies on: a unit raises busy only in the cycle after an
  // apply, and new work counts in the epoch of the cycle it starts
  for (genvar unit = 0; unit < CONSUMERS; unit++) begin : g_unit
    a_busy_after_apply :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && busy[unit] && !$past(
        busy[unit]
    ) |-> $past(
        apply
    ));

    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      a_work_in_current_epoch :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && pending[unit][slot] && !$past(
          pending[unit][slot]
      ) |-> $past(
          epoch
      ) == 1'(slot));
    end
  end

  // Cover points
  c_flush_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      flush != '0 && count[!flush[0]] == COUNT_WIDTH'(CMDQ_DEPTH));

  c_flush_offer_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) send_valid && !send_ready ##1 flush_now);

  c_flush_holds_arrival :
  cover property (@(posedge clk) disable iff (!rst_n) take_valid && flush_now);

  c_bump_shared :
  cover property (@(posedge clk) disable iff (!rst_n) waiting > DRAIN_COUNT_WIDTH'(1));

  c_sync_sent :
  cover property (@(posedge clk) disable iff (!rst_n) send_fire && send_cmd.op == CMD_SYNC);

  for (genvar op = CMD_INV_S1_ADDR; op <= CMD_INV_ALL; op++) begin : g_scope
    c_apply_scope :
    cover property (@(posedge clk) disable iff (!rst_n) apply && apply_cmd.op == cmd_op_e'(op));
  end
endmodule
