// AXI4 client model: issues queued requests and W beats, throttles R and B
module tb_axi_client #(
    parameter int PORT = 0
) (
    input logic clk,
    input logic reset_n,
    tb_axi_if.manager bus
);
  import tb_pkg::*;

  // Read address
  always @(posedge clk) begin
    if (!reset_n) begin
      bus.arvalid <= 1'b0;
    end else if (!bus.arvalid || bus.arready) begin
      if (read_requests[PORT].size() != 0 && !chance(valid_gaps)) begin
        request_t request;
        request = read_requests[PORT].pop_front();
        bus.artag <= request.tag;
        bus.arid <= request.id;
        bus.araddr <= request.addr;
        bus.arlen <= request.len;
        bus.arsize <= request.size;
        bus.arburst <= request.burst;
        bus.arlock <= request.lock;
        bus.arcache <= request.cache;
        bus.arprot <= request.prot;
        bus.arqos <= request.qos;
        bus.aruser <= request.user;
        bus.arvalid <= 1'b1;
      end else begin
        bus.arvalid <= 1'b0;
      end
    end
  end

  // Write address
  always @(posedge clk) begin
    if (!reset_n) begin
      bus.awvalid <= 1'b0;
    end else if (!bus.awvalid || bus.awready) begin
      if (write_requests[PORT].size() != 0 && !chance(valid_gaps)) begin
        request_t request;
        request = write_requests[PORT].pop_front();
        bus.awtag <= request.tag;
        bus.awid <= request.id;
        bus.awaddr <= request.addr;
        bus.awlen <= request.len;
        bus.awsize <= request.size;
        bus.awburst <= request.burst;
        bus.awlock <= request.lock;
        bus.awcache <= request.cache;
        bus.awprot <= request.prot;
        bus.awqos <= request.qos;
        bus.awuser <= request.user;
        bus.awvalid <= 1'b1;
      end else begin
        bus.awvalid <= 1'b0;
      end
    end
  end

  // Write data runs on its own, so a burst can start before its AW is accepted
  always @(posedge clk) begin
    if (!reset_n) begin
      bus.wvalid <= 1'b0;
    end else if (!bus.wvalid || bus.wready) begin
      if (write_beats[PORT].size() != 0 && !chance(valid_gaps)) begin
        beat_t beat;
        beat = write_beats[PORT].pop_front();
        bus.wtag   <= beat.tag;
        bus.wdata  <= beat.data;
        bus.wstrb  <= beat.strb;
        bus.wlast  <= beat.last;
        bus.wvalid <= 1'b1;
      end else begin
        bus.wvalid <= 1'b0;
      end
    end
  end

  // Response backpressure
  always @(posedge clk) begin
    if (!reset_n) begin
      bus.rready <= 1'b0;
      bus.bready <= 1'b0;
    end else begin
      bus.rready <= !chance(backpressure);
      bus.bready <= !chance(backpressure);
    end
  end

endmodule
