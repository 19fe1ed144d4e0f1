// Reference of the bank queues and flush slots of kt_inv, for checkers and proofs
module kt_inv_queue_ref
  import kt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input inv_cmd_t cmd,
    input logic send_fire,
    input inv_cmd_t send_cmd,
    output logic written_valid,
    output inv_cmd_t written_cmd,
    output logic [NUM_WORLDS-1:0] written_queued,
    output inv_cmd_t [NUM_WORLDS-1:0][CMDQ_DEPTH-1:0] entries,
    output logic [NUM_WORLDS-1:0][$clog2(CMDQ_DEPTH+1)-1:0] count,
    output logic [NUM_WORLDS-1:0] slot,
    output logic [NUM_WORLDS-1:0] slot_all
);
  localparam int DEPTH = CMDQ_DEPTH;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  function automatic logic is_flush(cmd_op_e op);
    return op == CMD_INV_WORLD || op == CMD_INV_ALL;
  endfunction

  // The registers each opcode names, as the command table gives them
  function automatic inv_cmd_t named_fields(inv_cmd_t raw);
    named_fields = '0;
    named_fields.op = raw.op;
    named_fields.world = raw.world;
    if (raw.op inside {CMD_INV_S1_ADDR, CMD_INV_S1_ADDR_VMID, CMD_INV_S2_ADDR}) begin
      named_fields.vpn = raw.vpn;
    end
    if (raw.op inside {CMD_INV_S1_ADDR, CMD_INV_ASID}) named_fields.asid = raw.asid;
    if (raw.op inside {CMD_INV_S1_ADDR, CMD_INV_S1_ADDR_VMID, CMD_INV_S2_ADDR, CMD_INV_ASID,
                       CMD_INV_VMID}) begin
      named_fields.vmid = raw.vmid;
    end
    if (raw.op == CMD_INV_STREAM) named_fields.sid = raw.sid;
  endfunction

  // A written command counts in the cycle after the write, when kt_inv holds it
  always_ff @(posedge clk) begin
    if (!rst_n) written_valid <= 1'b0;
    else written_valid <= cmd_valid;
    written_cmd <= named_fields(cmd);
  end

  always_comb begin
    for (int bank = 0; bank < NUM_WORLDS; bank++) begin
      written_queued[bank] = written_valid && !is_flush(written_cmd.op) &&
          written_cmd.world == 1'(bank);
    end
  end

  // Per bank: a sent head leaves, a flush keeps only the syncs in their order,
  // and a queued command joins at the tail
  for (genvar bank = 0; bank < NUM_WORLDS; bank++) begin : g_bank
    logic sent_here;
    logic flush_here;
    inv_cmd_t [DEPTH-1:0] entries_q;
    logic [COUNT_WIDTH-1:0] count_q;
    logic slot_q;
    logic slot_all_q;
    inv_cmd_t [DEPTH-1:0] next_entries;
    logic [COUNT_WIDTH-1:0] next_count;

    assign entries[bank] = entries_q;
    assign count[bank] = count_q;
    assign slot[bank] = slot_q;
    assign slot_all[bank] = slot_all_q;

    assign sent_here = send_fire && send_cmd.world == 1'(bank);
    assign flush_here = written_valid && is_flush(written_cmd.op) && written_cmd.world == 1'(bank);

    always_comb begin
      next_entries = entries_q;
      next_count   = count_q;

      if (sent_here && !is_flush(send_cmd.op)) begin
        for (int index = 0; index < DEPTH - 1; index++) begin
          next_entries[index] = next_entries[index+1];
        end
        next_count = next_count - 1'b1;
      end

      if (flush_here) begin
        for (int index = DEPTH - 1; index >= 0; index--) begin
          if (COUNT_WIDTH'(index) < next_count && next_entries[index].op != CMD_SYNC) begin
            for (int later = index; later < DEPTH - 1; later++) begin
              next_entries[later] = next_entries[later+1];
            end
            next_count = next_count - 1'b1;
          end
        end
      end

      if (written_queued[bank]) begin
        for (int index = 0; index < DEPTH; index++) begin
          if (COUNT_WIDTH'(index) == next_count) next_entries[index] = written_cmd;
        end
        next_count = next_count + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q <= '0;
        slot_q <= 1'b0;
        slot_all_q <= 1'b0;
      end else begin
        count_q <= next_count;
        if (flush_here) begin
          slot_q <= 1'b1;
          slot_all_q <= written_cmd.op == CMD_INV_ALL || (slot_all_q && !(sent_here && is_flush(
              send_cmd.op
          )));
        end else if (sent_here && is_flush(send_cmd.op)) begin
          slot_q <= 1'b0;
          slot_all_q <= 1'b0;
        end
      end
      entries_q <= next_entries;
    end
  end
endmodule
