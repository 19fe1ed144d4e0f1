// Table-port memory for the walker testbench: random latency, beats of
// different IDs interleaved in any order, injected SLVERR and DECERR
/* verilator lint_off BLKSEQ */
module tb_ptw_mem (
    input logic clk,
    input logic rst_n,
    input longint cycle,
    kt_axi_if.slave port
);
  import tb_ptw_pkg::*;

  typedef struct {
    int serial;
    int id;
    bit [39:0] addr;
    int beats;
    int beat;
    longint due;
  } burst_t;

  burst_t bursts[$];
  int serial;
  int current;
  int protocol_errors;
  bit trace = $test$plusargs("trace_mem");

  // Write channels are not used by the walker
  assign port.aw_ready = 1'b0;
  assign port.w_ready = 1'b0;
  assign port.b_valid = 1'b0;
  assign port.b_id = '0;
  assign port.b_resp = '0;

  function automatic int find(int wanted);
    foreach (bursts[i]) if (bursts[i].serial == wanted) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      outstanding = 0;
      current = -1;
      port.ar_ready <= 1'b0;
      port.r_valid  <= 1'b0;
    end else begin
      // Address
      if (port.ar_valid && port.ar_ready) begin
        burst_t burst;
        if (port.ar_size != 3'd3 || port.ar_burst != 2'b01) protocol_errors++;
        burst.serial = serial++;
        burst.id = int'(port.ar_id);
        burst.addr = port.ar_addr;
        burst.beats = int'(port.ar_len) + 1;
        burst.beat = 0;
        burst.due = cycle + longint'($urandom_range(latency_max, latency_min));
        bursts.push_back(burst);
        if (trace)
          $display("%0d AR id %0d addr %h len %0d", cycle, burst.id, burst.addr, burst.beats - 1);
        ar_log.push_back('{cycle, burst.id, burst.addr, burst.beats - 1, port.ar_prot});
        reads++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      port.ar_ready <= $urandom_range(99) < ar_ready_percent;

      // Data: after each accepted beat, pick any due burst for the next one
      if (port.r_valid && port.r_ready) begin
        int index;
        if (trace) $display("%0d R id %0d last %0d", cycle, port.r_id, port.r_last);
        index = find(current);
        bursts[index].beat++;
        if (bursts[index].beat == bursts[index].beats) begin
          bursts.delete(index);
          outstanding--;
        end
        current = -1;
      end
      if (!port.r_valid || port.r_ready) begin
        int due[$];
        due.delete();
        foreach (bursts[i]) if (bursts[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          burst_t burst;
          bit [39:0] beat_addr;
          burst = bursts[due[$urandom_range(due.size()-1)]];
          beat_addr = burst.addr + 40'(burst.beat * 8);
          current = burst.serial;
          port.r_valid <= 1'b1;
          port.r_id <= 4'(burst.id);
          port.r_data <= mem_read(beat_addr);
          port.r_resp <= error_of(beat_addr);
          port.r_last <= burst.beat == burst.beats - 1;
        end else begin
          port.r_valid <= 1'b0;
        end
      end
    end
  end
endmodule
