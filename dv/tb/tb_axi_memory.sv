// Downstream memory model: random latency, reordering across IDs, random READY
module tb_axi_memory (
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
  burst_t writes[$];
  burst_t responses[$];
  int unsigned early_w_bursts;
  longint unsigned read_due[16];
  longint unsigned write_due[16];
  int read_current;
  int write_current;

  function automatic longint unsigned due_after(longint unsigned last);
    longint unsigned due;
    due = cycle + pick(down_latency_min, down_latency_max);
    return (due <= last) ? last + 1 : due;
  endfunction

  // Only the oldest burst of each ID may go, which keeps every ID in order
  function automatic int choose(ref burst_t bursts[$], input int avoid);
    int candidates[$];
    bit [15:0] seen;
    seen = '0;
    for (int i = 0; i < bursts.size(); i++) begin
      if (!seen[bursts[i].id]) begin
        seen[bursts[i].id] = 1'b1;
        if (bursts[i].due <= cycle && i != avoid) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return avoid;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic void clear();
    reads.delete();
    writes.delete();
    responses.delete();
    early_w_bursts = 0;
    read_current   = -1;
    write_current  = -1;
    for (int id = 0; id < 16; id++) begin
      read_due[id]  = 0;
      write_due[id] = 0;
    end
  endfunction

  initial clear();

  // Read channels
  always @(posedge clk) begin
    if (!reset_n) begin
      clear();
      bus.arready <= 1'b0;
      bus.rvalid  <= 1'b0;
    end else begin
      if (bus.arvalid && bus.arready) begin
        burst_t burst;
        burst.id = bus.arid;
        burst.addr = bus.araddr[39:0];
        burst.len = bus.arlen;
        burst.beat = 0;
        burst.due = due_after(read_due[bus.arid]);
        read_due[bus.arid] = burst.due;
        reads.push_back(burst);
      end
      bus.arready <= !chance(backpressure);

      if (bus.rvalid && bus.rready) begin
        reads[read_current].beat++;
        if (reads[read_current].beat > reads[read_current].len) begin
          reads.delete(read_current);
          read_current = -1;
        end
      end
      if (!bus.rvalid || bus.rready) begin
        int next;
        next = read_current;
        if (next < 0 || chance(interleave)) next = choose(reads, read_current);
        if (next >= 0 && !chance(valid_gaps)) begin
          read_current = next;
          bus.rid <= reads[next].id;
          bus.rdata <= down_data(reads[next].addr, reads[next].beat);
          bus.rresp <= down_resp(reads[next].addr);
          bus.rlast <= reads[next].beat == reads[next].len;
          bus.rvalid <= 1'b1;
        end else begin
          bus.rvalid <= 1'b0;
        end
      end
    end
  end

  // Write channels
  always @(posedge clk) begin
    if (!reset_n) begin
      bus.awready <= 1'b0;
      bus.wready  <= 1'b0;
      bus.bvalid  <= 1'b0;
    end else begin
      if (bus.awvalid && bus.awready) begin
        burst_t burst;
        burst.id   = bus.awid;
        burst.addr = bus.awaddr[39:0];
        burst.len  = bus.awlen;
        burst.beat = 0;
        burst.due  = 0;
        writes.push_back(burst);
      end
      if (bus.wvalid && bus.wready && bus.wlast) early_w_bursts++;
      while (early_w_bursts != 0 && writes.size() != 0) begin
        burst_t burst;
        burst = writes.pop_front();
        burst.due = due_after(write_due[burst.id]);
        write_due[burst.id] = burst.due;
        responses.push_back(burst);
        early_w_bursts--;
      end
      bus.awready <= !chance(backpressure);
      bus.wready  <= !chance(backpressure);

      if (bus.bvalid && bus.bready) begin
        responses.delete(write_current);
        write_current = -1;
      end
      if (!bus.bvalid || bus.bready) begin
        int next;
        next = choose(responses, -1);
        if (next >= 0 && !chance(valid_gaps)) begin
          write_current = next;
          bus.bid <= responses[next].id;
          bus.bresp <= down_resp(responses[next].addr);
          bus.bvalid <= 1'b1;
        end else begin
          bus.bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
