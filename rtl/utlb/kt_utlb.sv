// Client port: micro-TLB, pending queues, W hold buffer and responses of one AXI4 client.
// Reads and writes each have their own two-cycle lookup into the shared 32 entries, and
// requests that cannot issue at once wait in their direction's queue for a descriptor, an
// L2 answer or their turn within the ID. The port sends descriptor misses to kt_ctx, page
// requests to the L2, and STREAM and DESC_ACCESS fault records to kt_fault.
module kt_utlb
  import kt_pkg::*;
  import kt_utlb_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    kt_axi_if.slave client,
    kt_axi_if.master down,
    kt_ctx_if.port ctx,
    kt_l2_req_if.port l2,
    kt_cfg_if.unit cfg,
    kt_inv_if.unit inv,
    kt_fault_if.source fault,
    output logic idle
);

  addr_req_t ar_in;
  addr_req_t aw_in;
  addr_req_t ar_out;
  addr_req_t aw_out;
  logic aw_accept;

  // Micro-TLB
  logic [VPN_WIDTH-1:0] ar_vpn;
  logic [UTLB_ENTRIES-1:0] ar_match;
  logic [UTLB_ENTRIES-1:0] ar_match_q;
  ctx_t ar_ctx;
  logic [UTLB_ENTRIES-1:0] ar_hits;
  entry_t ar_entry;
  logic ar_used;
  logic ar_touch;
  logic [VPN_WIDTH-1:0] aw_vpn;
  logic [UTLB_ENTRIES-1:0] aw_match;
  logic [UTLB_ENTRIES-1:0] aw_match_q;
  ctx_t aw_ctx;
  logic [UTLB_ENTRIES-1:0] aw_hits;
  entry_t aw_entry;
  logic aw_used;
  logic aw_touch;
  logic [VPN_WIDTH-1:0] probe_vpn;
  ctx_t probe_ctx;
  logic probe_ready;
  logic probe_hit;
  logic install_valid;
  entry_t install_entry;
  logic install_used;

  // Slot table
  logic ar_miss_valid;
  lookup_t ar_miss;
  logic ar_join;
  logic ar_alloc;
  logic [PEND_TAG_WIDTH-1:0] ar_tag;
  logic ar_filled;
  logic aw_miss_valid;
  lookup_t aw_miss;
  logic aw_join;
  logic aw_alloc;
  logic [PEND_TAG_WIDTH-1:0] aw_tag;
  logic aw_filled;
  logic ar_retry_valid;
  lookup_t ar_retry;
  logic [QUEUE_INDEX_WIDTH-1:0] ar_retry_index;
  logic ar_retry_take;
  logic aw_retry_valid;
  lookup_t aw_retry;
  logic [QUEUE_INDEX_WIDTH-1:0] aw_retry_index;
  logic aw_retry_take;
  logic retry_done;
  logic retry_done_write;
  logic [QUEUE_INDEX_WIDTH-1:0] retry_done_index;
  logic [PEND_TAG_WIDTH-1:0] retry_done_tag;
  logic ar_prefetch_valid;
  prefetch_t ar_prefetch;
  logic ar_prefetch_accept;
  logic aw_prefetch_valid;
  prefetch_t aw_prefetch;
  logic aw_prefetch_accept;
  logic fill_prefetch;

  // Descriptor asks
  logic [SID_WIDTH-1:0] ar_s1_sid;
  logic ar_s1_world;
  logic [SID_WIDTH-1:0] aw_s1_sid;
  logic aw_s1_world;
  logic ar_desc_known;
  logic aw_desc_known;
  logic ar_ask_valid;
  logic [SID_WIDTH-1:0] ar_ask_sid;
  logic ar_ask_world;
  logic aw_ask_valid;
  logic [SID_WIDTH-1:0] aw_ask_sid;
  logic aw_ask_world;
  logic asked_valid;
  logic [SID_WIDTH-1:0] asked_sid;
  logic asked_world;
  logic [DESC_ASKS-1:0] ask_table_valid;
  logic [SID_WIDTH-1:0] ask_table_sid[DESC_ASKS];
  logic [DESC_ASKS-1:0] ask_table_world;
  logic [DESC_ASKS-1:0] ask_table_free;
  logic [DESC_ASKS-1:0] ask_table_clear;
  logic miss_valid_q;
  logic miss_load;
  logic ask_turn;

  // W order
  logic [BEAT_POS_WIDTH-1:0] beat_pos;
  logic [BEAT_POS_WIDTH-1:0] beat_head;
  logic worder_valid;
  logic worder_ready;
  worder_t worder;
  logic drained_valid;
  logic [QUEUE_INDEX_WIDTH-1:0] drained_index;

  // Records and errors
  logic ar_record_valid;
  fault_rec_t ar_record;
  logic ar_record_take;
  logic aw_record_valid;
  fault_rec_t aw_record;
  logic aw_record_take;
  logic record_turn;
  logic fault_valid_q;
  logic ar_error_valid;
  logic [ID_WIDTH-1:0] ar_error_id;
  logic [7:0] ar_error_len;
  logic [QUEUE_INDEX_WIDTH-1:0] ar_error_index;
  logic ar_error_done;
  logic [QUEUE_INDEX_WIDTH-1:0] ar_error_done_index;
  logic aw_error_valid;
  logic [ID_WIDTH-1:0] aw_error_id;
  logic [QUEUE_INDEX_WIDTH-1:0] aw_error_index;
  logic aw_error_done;
  logic [QUEUE_INDEX_WIDTH-1:0] aw_error_done_index;
  logic read_done_valid;
  logic [ID_WIDTH-1:0] read_done_id;
  logic read_done_error;
  logic write_done_valid;
  logic [ID_WIDTH-1:0] write_done_id;
  logic write_done_error;

  // Status
  logic [1:0] ar_pending;
  logic [1:0] aw_pending;
  logic [1:0] pages_pending;
  logic ar_idle;
  logic aw_idle;
  logic pages_idle;
  logic wbuf_idle;
  logic resp_idle;

  // Client address channels
  assign ar_in = '{
          id: client.ar_id,
          addr: client.ar_addr,
          len: client.ar_len,
          size: client.ar_size,
          burst: client.ar_burst,
          lock: client.ar_lock,
          cache: client.ar_cache,
          prot: client.ar_prot,
          qos: client.ar_qos,
          user: client.ar_user
      };
  assign aw_in = '{
          id: client.aw_id,
          addr: client.aw_addr,
          len: client.aw_len,
          size: client.aw_size,
          burst: client.aw_burst,
          lock: client.aw_lock,
          cache: client.aw_cache,
          prot: client.aw_prot,
          qos: client.aw_qos,
          user: client.aw_user
      };
  assign aw_accept = client.aw_valid && client.aw_ready;

  // Downstream address channels
  assign down.ar_id = ar_out.id;
  // The downstream address is PA_WIDTH wide in kt_top. Lint of this module alone sees the
  // interface default, so the width warning is off for the two address lines.
  /* verilator lint_off WIDTHEXPAND */
  assign down.ar_addr = ar_out.addr[PA_WIDTH-1:0];
  /* verilator lint_on WIDTHEXPAND */
  assign down.ar_len = ar_out.len;
  assign down.ar_size = ar_out.size;
  assign down.ar_burst = ar_out.burst;
  assign down.ar_lock = ar_out.lock;
  assign down.ar_cache = ar_out.cache;
  assign down.ar_prot = ar_out.prot;
  assign down.ar_qos = ar_out.qos;
  assign down.ar_user = ar_out.user;
  assign down.aw_id = aw_out.id;
  /* verilator lint_off WIDTHEXPAND */
  assign down.aw_addr = aw_out.addr[PA_WIDTH-1:0];
  /* verilator lint_on WIDTHEXPAND */
  assign down.aw_len = aw_out.len;
  assign down.aw_size = aw_out.size;
  assign down.aw_burst = aw_out.burst;
  assign down.aw_lock = aw_out.lock;
  assign down.aw_cache = aw_out.cache;
  assign down.aw_prot = aw_out.prot;
  assign down.aw_qos = aw_out.qos;
  assign down.aw_user = aw_out.user;

  kt_utlb_entries u_entries (
      .clk(clk),
      .rst_n(rst_n),
      .ar_vpn(ar_vpn),
      .ar_match(ar_match),
      .ar_match_q(ar_match_q),
      .ar_ctx(ar_ctx),
      .ar_hits(ar_hits),
      .ar_entry(ar_entry),
      .ar_used(ar_used),
      .ar_touch(ar_touch),
      .aw_vpn(aw_vpn),
      .aw_match(aw_match),
      .aw_match_q(aw_match_q),
      .aw_ctx(aw_ctx),
      .aw_hits(aw_hits),
      .aw_entry(aw_entry),
      .aw_used(aw_used),
      .aw_touch(aw_touch),
      .probe_vpn(probe_vpn),
      .probe_ctx(probe_ctx),
      .probe_ready(probe_ready),
      .probe_hit(probe_hit),
      .fill_valid(l2.fill_valid),
      .install_valid(install_valid),
      .install_entry(install_entry),
      .install_used(install_used),
      .inv_apply(inv.apply),
      .inv_cmd(inv.cmd)
  );

  kt_utlb_pipe #(
      .IS_WRITE(1'b0),
      .PORT(PORT)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(client.ar_valid),
      .in_ready(client.ar_ready),
      .in_req(ar_in),
      .out_valid(down.ar_valid),
      .out_ready(down.ar_ready),
      .out_req(ar_out),
      .desc_entries(ctx.entries),
      .desc_fill_valid(ctx.desc_fill_valid),
      .desc_fill(ctx.desc_fill),
      .s1_sid(ar_s1_sid),
      .s1_world(ar_s1_world),
      .desc_known(ar_desc_known),
      .ask_valid(ar_ask_valid),
      .ask_sid(ar_ask_sid),
      .ask_world(ar_ask_world),
      .asked_valid(asked_valid),
      .asked_sid(asked_sid),
      .asked_world(asked_world),
      .lookup_vpn(ar_vpn),
      .lookup_match(ar_match),
      .lookup_match_q(ar_match_q),
      .lookup_ctx(ar_ctx),
      .lookup_hits(ar_hits),
      .lookup_entry(ar_entry),
      .lookup_used(ar_used),
      .lookup_touch(ar_touch),
      .miss_valid(ar_miss_valid),
      .miss(ar_miss),
      .miss_join(ar_join),
      .miss_alloc(ar_alloc),
      .miss_tag(ar_tag),
      .miss_filled(ar_filled),
      .fill_valid(l2.fill_valid),
      .fill(l2.fill),
      .fill_prefetch(fill_prefetch),
      .retry_valid(ar_retry_valid),
      .retry(ar_retry),
      .retry_index(ar_retry_index),
      .retry_take(ar_retry_take),
      .retry_done(retry_done && !retry_done_write),
      .retry_done_index(retry_done_index),
      .retry_done_tag(retry_done_tag),
      .prefetch_valid(ar_prefetch_valid),
      .prefetch(ar_prefetch),
      .prefetch_accept(ar_prefetch_accept),
      .beat_pos('0),
      .beat_head('0),
      .worder_ready(1'b0),
      // Reads have no W order
      /* verilator lint_off PINCONNECTEMPTY */
      .worder_valid(),
      .worder(),
      /* verilator lint_on PINCONNECTEMPTY */
      .drained_valid(1'b0),
      .drained_index('0),
      .record_valid(ar_record_valid),
      .record(ar_record),
      .record_take(ar_record_take),
      .error_valid(ar_error_valid),
      .error_id(ar_error_id),
      .error_len(ar_error_len),
      .error_index(ar_error_index),
      .error_done(ar_error_done),
      .error_done_index(ar_error_done_index),
      .done_valid(read_done_valid),
      .done_id(read_done_id),
      .done_error(read_done_error),
      .cfg_world(cfg.world),
      .inv_apply(inv.apply),
      .inv_cmd(inv.cmd),
      .inv_epoch(inv.epoch),
      .pending(ar_pending),
      .idle(ar_idle)
  );

  kt_utlb_pipe #(
      .IS_WRITE(1'b1),
      .PORT(PORT)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(client.aw_valid),
      .in_ready(client.aw_ready),
      .in_req(aw_in),
      .out_valid(down.aw_valid),
      .out_ready(down.aw_ready),
      .out_req(aw_out),
      .desc_entries(ctx.entries),
      .desc_fill_valid(ctx.desc_fill_valid),
      .desc_fill(ctx.desc_fill),
      .s1_sid(aw_s1_sid),
      .s1_world(aw_s1_world),
      .desc_known(aw_desc_known),
      .ask_valid(aw_ask_valid),
      .ask_sid(aw_ask_sid),
      .ask_world(aw_ask_world),
      .asked_valid(asked_valid),
      .asked_sid(asked_sid),
      .asked_world(asked_world),
      .lookup_vpn(aw_vpn),
      .lookup_match(aw_match),
      .lookup_match_q(aw_match_q),
      .lookup_ctx(aw_ctx),
      .lookup_hits(aw_hits),
      .lookup_entry(aw_entry),
      .lookup_used(aw_used),
      .lookup_touch(aw_touch),
      .miss_valid(aw_miss_valid),
      .miss(aw_miss),
      .miss_join(aw_join),
      .miss_alloc(aw_alloc),
      .miss_tag(aw_tag),
      .miss_filled(aw_filled),
      .fill_valid(l2.fill_valid),
      .fill(l2.fill),
      .fill_prefetch(fill_prefetch),
      .retry_valid(aw_retry_valid),
      .retry(aw_retry),
      .retry_index(aw_retry_index),
      .retry_take(aw_retry_take),
      .retry_done(retry_done && retry_done_write),
      .retry_done_index(retry_done_index),
      .retry_done_tag(retry_done_tag),
      .prefetch_valid(aw_prefetch_valid),
      .prefetch(aw_prefetch),
      .prefetch_accept(aw_prefetch_accept),
      .beat_pos(beat_pos),
      .beat_head(beat_head),
      .worder_ready(worder_ready),
      .worder_valid(worder_valid),
      .worder(worder),
      .drained_valid(drained_valid),
      .drained_index(drained_index),
      .record_valid(aw_record_valid),
      .record(aw_record),
      .record_take(aw_record_take),
      .error_valid(aw_error_valid),
      .error_id(aw_error_id),
      // A write error is one B whatever its length
      /* verilator lint_off PINCONNECTEMPTY */
      .error_len(),
      /* verilator lint_on PINCONNECTEMPTY */
      .error_index(aw_error_index),
      .error_done(aw_error_done),
      .error_done_index(aw_error_done_index),
      .done_valid(write_done_valid),
      .done_id(write_done_id),
      .done_error(write_done_error),
      .cfg_world(cfg.world),
      .inv_apply(inv.apply),
      .inv_cmd(inv.cmd),
      .inv_epoch(inv.epoch),
      .pending(aw_pending),
      .idle(aw_idle)
  );

  kt_utlb_pages u_pages (
      .clk(clk),
      .rst_n(rst_n),
      .ar_miss_valid(ar_miss_valid),
      .ar_miss(ar_miss),
      .ar_join(ar_join),
      .ar_alloc(ar_alloc),
      .ar_tag(ar_tag),
      .ar_filled(ar_filled),
      .aw_miss_valid(aw_miss_valid),
      .aw_miss(aw_miss),
      .aw_join(aw_join),
      .aw_alloc(aw_alloc),
      .aw_tag(aw_tag),
      .aw_filled(aw_filled),
      .ar_retry_valid(ar_retry_valid),
      .ar_retry(ar_retry),
      .ar_retry_index(ar_retry_index),
      .ar_retry_take(ar_retry_take),
      .aw_retry_valid(aw_retry_valid),
      .aw_retry(aw_retry),
      .aw_retry_index(aw_retry_index),
      .aw_retry_take(aw_retry_take),
      .retry_done(retry_done),
      .retry_done_write(retry_done_write),
      .retry_done_index(retry_done_index),
      .retry_done_tag(retry_done_tag),
      .ar_prefetch_valid(ar_prefetch_valid),
      .ar_prefetch(ar_prefetch),
      .ar_prefetch_accept(ar_prefetch_accept),
      .aw_prefetch_valid(aw_prefetch_valid),
      .aw_prefetch(aw_prefetch),
      .aw_prefetch_accept(aw_prefetch_accept),
      .probe_vpn(probe_vpn),
      .probe_ctx(probe_ctx),
      .probe_ready(probe_ready),
      .probe_hit(probe_hit),
      .install_valid(install_valid),
      .install_entry(install_entry),
      .install_used(install_used),
      .l2_req_valid(l2.req_valid),
      .l2_req_ready(l2.req_ready),
      .l2_req(l2.req),
      .l2_fill_valid(l2.fill_valid),
      .l2_fill(l2.fill),
      .fill_prefetch(fill_prefetch),
      .cfg_world(cfg.world),
      .inv_apply(inv.apply),
      .inv_cmd(inv.cmd),
      .inv_epoch(inv.epoch),
      .pending(pages_pending),
      .idle(pages_idle)
  );

  kt_utlb_wbuf u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .client_valid(client.w_valid),
      .client_ready(client.w_ready),
      .client_data(client.w_data),
      .client_strb(client.w_strb),
      .client_last(client.w_last),
      .down_valid(down.w_valid),
      .down_ready(down.w_ready),
      .down_data(down.w_data),
      .down_strb(down.w_strb),
      .down_last(down.w_last),
      .aw_accept(aw_accept),
      .aw_len(client.aw_len),
      .aw_pos(beat_pos),
      .head(beat_head),
      .push_valid(worder_valid),
      .push_ready(worder_ready),
      .push_order(worder),
      .drained_valid(drained_valid),
      .drained_index(drained_index),
      .idle(wbuf_idle)
  );

  kt_utlb_resp u_resp (
      .clk(clk),
      .rst_n(rst_n),
      .down_r_valid(down.r_valid),
      .down_r_ready(down.r_ready),
      .down_r_id(down.r_id),
      .down_r_data(down.r_data),
      .down_r_resp(down.r_resp),
      .down_r_last(down.r_last),
      .down_b_valid(down.b_valid),
      .down_b_ready(down.b_ready),
      .down_b_id(down.b_id),
      .down_b_resp(down.b_resp),
      .client_r_valid(client.r_valid),
      .client_r_ready(client.r_ready),
      .client_r_id(client.r_id),
      .client_r_data(client.r_data),
      .client_r_resp(client.r_resp),
      .client_r_last(client.r_last),
      .client_b_valid(client.b_valid),
      .client_b_ready(client.b_ready),
      .client_b_id(client.b_id),
      .client_b_resp(client.b_resp),
      .read_error_valid(ar_error_valid),
      .read_error_id(ar_error_id),
      .read_error_len(ar_error_len),
      .read_error_index(ar_error_index),
      .read_error_done(ar_error_done),
      .read_error_done_index(ar_error_done_index),
      .write_error_valid(aw_error_valid),
      .write_error_id(aw_error_id),
      .write_error_index(aw_error_index),
      .write_error_done(aw_error_done),
      .write_error_done_index(aw_error_done_index),
      .read_done_valid(read_done_valid),
      .read_done_id(read_done_id),
      .read_done_error(read_done_error),
      .write_done_valid(write_done_valid),
      .write_done_id(write_done_id),
      .write_done_error(write_done_error),
      .idle(resp_idle)
  );

  // Descriptor misses: one ask per stream and world, tracked until its set arrives. An apply
  // of the world forgets the ask, because its answer may now be stale and serves only the
  // requests that were already waiting. Later misses ask again.
  always_comb begin
    ar_desc_known = 1'b0;
    aw_desc_known = 1'b0;
    for (int i = 0; i < DESC_ASKS; i++) begin
      ask_table_clear[i] = (ctx.desc_fill_valid && !ctx.desc_fill.stale &&
                            ask_table_sid[i] == ctx.desc_fill.sid &&
                            ask_table_world[i] == ctx.desc_fill.world) ||
          (inv.apply && inv_marks_world(inv.cmd, ask_table_world[i]));
      if (ask_table_valid[i] && ask_table_sid[i] == ar_s1_sid &&
          ask_table_world[i] == ar_s1_world) begin
        ar_desc_known = 1'b1;
      end
      if (ask_table_valid[i] && ask_table_sid[i] == aw_s1_sid &&
          ask_table_world[i] == aw_s1_world) begin
        aw_desc_known = 1'b1;
      end
    end
    ask_table_free = '0;
    for (int i = 0; i < DESC_ASKS; i++) begin
      if (!ask_table_valid[i] && ask_table_free == '0) ask_table_free[i] = 1'b1;
    end
  end

  assign miss_load = (!miss_valid_q || ctx.miss_ready) && ask_table_free != '0 &&
      (ar_ask_valid || aw_ask_valid);
  assign asked_valid = miss_load;
  assign asked_sid = (ar_ask_valid && (!aw_ask_valid || !ask_turn)) ? ar_ask_sid : aw_ask_sid;
  assign asked_world = (ar_ask_valid && (!aw_ask_valid || !ask_turn)) ? ar_ask_world : aw_ask_world;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_valid_q <= 1'b0;
      ask_table_valid <= '0;
      ask_turn <= 1'b0;
    end else begin
      if (miss_load) miss_valid_q <= 1'b1;
      else if (ctx.miss_ready) miss_valid_q <= 1'b0;
      if (miss_load) ask_turn <= !ask_turn;
      for (int i = 0; i < DESC_ASKS; i++) begin
        if (miss_load && ask_table_free[i]) ask_table_valid[i] <= 1'b1;
        else if (ask_table_clear[i]) ask_table_valid[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (miss_load) begin
      ctx.miss_sid   <= asked_sid;
      ctx.miss_world <= asked_world;
    end
    for (int i = 0; i < DESC_ASKS; i++) begin
      if (miss_load && ask_table_free[i]) begin
        ask_table_sid[i]   <= asked_sid;
        ask_table_world[i] <= asked_world;
      end
    end
  end

  assign ctx.miss_valid = rst_n && miss_valid_q;

  // Fault records, one per cycle
  assign ar_record_take = ar_record_valid && (!aw_record_valid || !record_turn);
  assign aw_record_take = aw_record_valid && !ar_record_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
      record_turn   <= 1'b0;
    end else begin
      fault_valid_q <= ar_record_take || aw_record_take;
      if (ar_record_take) record_turn <= 1'b1;
      else if (aw_record_take) record_turn <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_record_take) fault.record <= ar_record;
    else if (aw_record_take) fault.record <= aw_record;
  end

  assign fault.valid = rst_n && fault_valid_q;

  // Status
  assign inv.busy = 1'b0;
  assign inv.pending = rst_n ? (ar_pending | aw_pending | pages_pending) : 2'b00;
  assign idle = !rst_n || (ar_idle && aw_idle && pages_idle && wbuf_idle && resp_idle &&
      !miss_valid_q && ask_table_valid == '0 && !fault_valid_q);
endmodule
