// Table-port memory: serves page-table and descriptor reads from the reference model's image
module tb_table_memory (
    input logic clk,
    input logic reset_n,
    tb_axi_if.subordinate bus
);
  import tb_pkg::*;

  typedef struct {
    bit [3:0] id;
    bit [39:0] addr;
    bit [7:0] len;
    int unsigned beat;
    longint unsigned due;
  } burst_t;

  burst_t reads[$];
  longint unsigned read_due[16];
  int current;

  function automatic longint unsigned due_after(longint unsigned last);
    longint unsigned due;
    due = cycle + pick(table_latency_min, table_latency_max);
    return (due <= last) ? last + 1 : due;
  endfunction

  function automatic int choose(int avoid);
    int candidates[$];
    bit [15:0] seen;
    seen = '0;
    for (int i = 0; i < reads.size(); i++) begin
      if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1'b1;
        if (reads[i].due <= cycle && i != avoid) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return avoid;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic void clear();
    reads.delete();
    current = -1;
    for (int id = 0; id < 16; id++) read_due[id] = 0;
  endfunction

  // Request checks
  function automatic void check_request();
    if (bus.arsize != 3'd3)
      fail($sformatf("t ARSIZE %0d at %h, expected 3", bus.arsize, bus.araddr));
    if (bus.arburst != BURST_INCR) fail($sformatf("t ARBURST %0d at %h", bus.arburst, bus.araddr));
    if (bus.arlen != 8'd0 && bus.arlen != 8'd3) begin
      fail($sformatf("t ARLEN %0d at %h, expected 0 or 3", bus.arlen, bus.araddr));
    end
    if (bus.arcache != 4'b0011) fail($sformatf("t ARCACHE %b at %h", bus.arcache, bus.araddr));
    if (bus.arprot[0] != 1'b1 || bus.arprot[2] != 1'b0) begin
      fail($sformatf("t ARPROT %b at %h", bus.arprot, bus.araddr));
    end
    if (bus.araddr[2:0] != 3'b000 || (bus.arlen == 8'd3 && bus.araddr[4:0] != 5'b0)) begin
      fail($sformatf("t ARADDR %h is misaligned for ARLEN %0d", bus.araddr, bus.arlen));
    end
  endfunction

  initial clear();

  always @(posedge clk) begin
    if (!reset_n) begin
      clear();
      bus.arready <= 1'b0;
      bus.rvalid  <= 1'b0;
    end else begin
      if (bus.arvalid && bus.arready) begin
        burst_t burst;
        check_request();
        burst.id = bus.arid;
        burst.addr = bus.araddr;
        burst.len = bus.arlen;
        burst.beat = 0;
        burst.due = due_after(read_due[bus.arid]);
        read_due[bus.arid] = burst.due;
        reads.push_back(burst);
      end
      bus.arready <= !chance(backpressure);

      if (bus.rvalid && bus.rready) begin
        reads[current].beat++;
        if (reads[current].beat > reads[current].len) begin
          reads.delete(current);
          current = -1;
        end
      end
      if (!bus.rvalid || bus.rready) begin
        int next;
        next = current;
        if (next < 0 || chance(interleave)) next = choose(current);
        if (next >= 0 && !chance(valid_gaps)) begin
          bit [39:0] addr;
          bit [ 1:0] resp;
          current = next;
          addr = reads[next].addr + 40'(8 * reads[next].beat);
          resp = model::table_resp(addr);
          bus.rid <= reads[next].id;
          bus.rresp <= resp;
          bus.rdata <= (resp == RESP_OKAY) ? model::mem_read64(addr) : {2{$urandom}};
          bus.rlast <= reads[next].beat == reads[next].len;
          bus.rvalid <= 1'b1;
        end else begin
          bus.rvalid <= 1'b0;
        end
      end
    end
  end

  // The fault writer is not built, so the write channels must stay idle
  always @(posedge clk) begin
    if (!reset_n) begin
      bus.awready <= 1'b0;
      bus.wready  <= 1'b0;
      bus.bvalid  <= 1'b0;
    end else begin
      bus.awready <= !chance(backpressure);
      bus.wready  <= !chance(backpressure);
      bus.bvalid  <= 1'b0;
      if (bus.awvalid)
        fail($sformatf("t AWVALID at %h while the write channels are idle", bus.awaddr));
      if (bus.wvalid) fail("t WVALID while the write channels are idle");
    end
  end

endmodule
