// AXI4 protocol checker for one port
module tb_axi_checker #(
    parameter string KIND = "s",
    parameter int PORT = -1
) (
    input logic clk,
    input logic rst_n,
    tb_axi_if.monitor bus
);
  import tb_pkg::*;

  localparam int DEPTH = 256;

  function automatic string name();
    return (PORT < 0) ? KIND : $sformatf("%s%0d", KIND, PORT);
  endfunction

  // Outstanding reads per ID
  logic [7:0] read_len[16][DEPTH];
  logic [7:0] read_head[16];
  logic [7:0] read_tail[16];
  int unsigned read_count[16];
  int unsigned read_beat[16];

  // Writes: AW lengths waiting for W, W bursts ahead of their AW, B order per ID
  logic [7:0] aw_len[DEPTH];
  logic [7:0] aw_head;
  logic [7:0] aw_tail;
  int unsigned aw_count;
  logic [7:0] early_len[DEPTH];
  logic [7:0] early_head;
  logic [7:0] early_tail;
  int unsigned early_count;
  int unsigned w_beat;
  int unsigned aw_number;
  int unsigned w_done;
  int unsigned write_number[16][DEPTH];
  logic [7:0] write_head[16];
  logic [7:0] write_tail[16];
  int unsigned write_count[16];

  logic ar_done;
  logic aw_done;
  logic w_beat_done;
  logic r_beat_done;
  logic b_done;
  logic r_known;
  logic r_last_expected;
  logic w_known;
  logic w_last_expected;
  logic b_allowed;

  assign ar_done = bus.arvalid && bus.arready;
  assign aw_done = bus.awvalid && bus.awready;
  assign w_beat_done = bus.wvalid && bus.wready;
  assign r_beat_done = bus.rvalid && bus.rready;
  assign b_done = bus.bvalid && bus.bready;

  // An AW accepted in the same cycle as a W beat owns it when nothing older is waiting
  always_comb begin
    r_known = read_count[bus.rid] != 0;
    r_last_expected = read_beat[bus.rid] == 32'(read_len[bus.rid][read_head[bus.rid]]);
    w_known = aw_count != 0 || (aw_done && early_count == 0);
    w_last_expected = w_beat == 32'(aw_count != 0 ? aw_len[aw_head] : bus.awlen);
    b_allowed = write_count[bus.bid] != 0 && write_number[bus.bid][write_head[bus.bid]] < w_done;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < 16; id++) begin
        read_head[id]   <= '0;
        read_tail[id]   <= '0;
        read_count[id]  <= 0;
        read_beat[id]   <= 0;
        write_head[id]  <= '0;
        write_tail[id]  <= '0;
        write_count[id] <= 0;
      end
      aw_head <= '0;
      aw_tail <= '0;
      aw_count <= 0;
      early_head <= '0;
      early_tail <= '0;
      early_count <= 0;
      w_beat <= 0;
      aw_number <= 0;
      w_done <= 0;
    end else begin
      int unsigned aw_count_next;
      int unsigned early_count_next;
      logic [7:0] aw_head_next;
      logic [7:0] aw_tail_next;
      logic [7:0] early_head_next;
      logic [7:0] early_tail_next;

      // Reads
      if (ar_done) begin
        if (read_count[bus.arid] == DEPTH)
          fail($sformatf("%s more than %0d reads of ID %0d", name(), DEPTH, bus.arid));
        read_len[bus.arid][read_tail[bus.arid]] <= bus.arlen;
        read_tail[bus.arid] <= read_tail[bus.arid] + 8'd1;
      end
      for (int id = 0; id < 16; id++) begin
        logic push;
        logic pop;
        push = ar_done && bus.arid == 4'(id);
        pop  = r_beat_done && r_known && bus.rid == 4'(id) && bus.rlast;
        read_count[id] <= read_count[id] + (push ? 1 : 0) - (pop ? 1 : 0);
        if (pop) read_head[id] <= read_head[id] + 8'd1;
      end
      if (r_beat_done && r_known) read_beat[bus.rid] <= bus.rlast ? 0 : read_beat[bus.rid] + 1;

      // Write address and data pairing
      aw_count_next = aw_count;
      aw_head_next = aw_head;
      aw_tail_next = aw_tail;
      early_count_next = early_count;
      early_head_next = early_head;
      early_tail_next = early_tail;
      if (aw_done) begin
        write_number[bus.awid][write_tail[bus.awid]] <= aw_number;
        write_tail[bus.awid] <= write_tail[bus.awid] + 8'd1;
        aw_number <= aw_number + 1;
        if (early_count_next != 0) begin
          early_head_next = early_head_next + 8'd1;
          early_count_next--;
        end else begin
          aw_len[aw_tail_next] <= bus.awlen;
          aw_tail_next = aw_tail_next + 8'd1;
          aw_count_next++;
        end
      end
      if (w_beat_done) begin
        if (bus.wlast) begin
          w_done <= w_done + 1;
          if (aw_count_next != 0) begin
            aw_head_next = aw_head_next + 8'd1;
            aw_count_next--;
          end else begin
            early_len[early_tail_next] <= 8'(w_beat);
            early_tail_next = early_tail_next + 8'd1;
            early_count_next++;
          end
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (aw_count_next > DEPTH || early_count_next > DEPTH) begin
        fail($sformatf("%s write tracking overflow", name()));
      end
      aw_count <= aw_count_next;
      aw_head <= aw_head_next;
      aw_tail <= aw_tail_next;
      early_count <= early_count_next;
      early_head <= early_head_next;
      early_tail <= early_tail_next;

      // Write responses
      for (int id = 0; id < 16; id++) begin
        logic push;
        logic pop;
        push = aw_done && bus.awid == 4'(id);
        pop  = b_done && b_allowed && bus.bid == 4'(id);
        write_count[id] <= write_count[id] + (push ? 1 : 0) - (pop ? 1 : 0);
        if (pop) write_head[id] <= write_head[id] + 8'd1;
      end
    end
  end

  // VALID held until READY
  a_ar_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bus.arvalid && !bus.arready |=> bus.arvalid)
  else fail($sformatf("%s ARVALID dropped before ARREADY", name()));
  a_aw_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bus.awvalid && !bus.awready |=> bus.awvalid)
  else fail($sformatf("%s AWVALID dropped before AWREADY", name()));
  a_w_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bus.wvalid && !bus.wready |=> bus.wvalid)
  else fail($sformatf("%s WVALID dropped before WREADY", name()));
  a_r_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bus.rvalid && !bus.rready |=> bus.rvalid)
  else fail($sformatf("%s RVALID dropped before RREADY", name()));
  a_b_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bus.bvalid && !bus.bready |=> bus.bvalid)
  else fail($sformatf("%s BVALID dropped before BREADY", name()));

  // Payload held until READY
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bus.arvalid && !bus.arready |=> $stable(
      {
        bus.arid,
        bus.araddr,
        bus.arlen,
        bus.arsize,
        bus.arburst,
        bus.arlock,
        bus.arcache,
        bus.arprot,
        bus.arqos,
        bus.aruser
      }
  ))
  else fail($sformatf("%s AR payload changed before ARREADY", name()));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bus.awvalid && !bus.awready |=> $stable(
      {
        bus.awid,
        bus.awaddr,
        bus.awlen,
        bus.awsize,
        bus.awburst,
        bus.awlock,
        bus.awcache,
        bus.awprot,
        bus.awqos,
        bus.awuser
      }
  ))
  else fail($sformatf("%s AW payload changed before AWREADY", name()));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bus.wvalid && !bus.wready |=> $stable(
      {bus.wdata, bus.wstrb, bus.wlast}
  ))
  else fail($sformatf("%s W payload changed before WREADY", name()));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bus.rvalid && !bus.rready |=> $stable(
      {bus.rid, bus.rdata, bus.rresp, bus.rlast}
  ))
  else fail($sformatf("%s R payload changed before RREADY", name()));
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bus.bvalid && !bus.bready |=> $stable(
      {bus.bid, bus.bresp}
  ))
  else fail($sformatf("%s B payload changed before BREADY", name()));

  // Burst lengths and responses
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) r_beat_done |-> r_known)
  else fail($sformatf("%s R beat of ID %0d with no AR outstanding", name(), bus.rid));
  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) r_beat_done && r_known |->
      bus.rlast == r_last_expected)
  else
    fail($sformatf(
         "%s RLAST %0d on beat %0d of ID %0d, ARLEN %0d",
         name(),
         bus.rlast,
         read_beat[bus.rid],
         bus.rid,
         read_len[bus.rid][read_head[bus.rid]]
         ));
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_beat_done && w_known |->
      bus.wlast == w_last_expected)
  else fail($sformatf("%s WLAST %0d on beat %0d", name(), bus.wlast, w_beat));
  a_early_w :
  assert property (@(posedge clk) disable iff (!rst_n) aw_done && early_count != 0 |->
      bus.awlen == early_len[early_head])
  else
    fail($sformatf(
         "%s W burst of %0d beats for AWLEN %0d", name(), early_len[early_head] + 1, bus.awlen));
  a_b_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) b_done |-> b_allowed)
  else fail($sformatf("%s B of ID %0d before its AW and last W beat", name(), bus.bid));

endmodule
