// Descriptor cache to one port: the cached table, misses and arriving sets
interface kt_ctx_if;
  import kt_pkg::*;

  // Table read by the port's cycle-0 lookup. written[i] is high in the cycle
  // whose closing edge writes slot i, which is also the cycle of that set's
  // desc_fill broadcast.
  ctx_entry_t [CTX_ENTRIES-1:0] entries;
  logic [CTX_ENTRIES-1:0] written;

  // Descriptor miss from the port
  logic miss_valid;
  logic miss_ready;
  logic [SID_WIDTH-1:0] miss_sid;
  logic miss_world;

  // Set arriving from memory, seen by every port in the same cycle
  logic desc_fill_valid;
  desc_fill_t desc_fill;

  modport ctx(
      output entries, written,
      input miss_valid, miss_sid, miss_world,
      output miss_ready,
      output desc_fill_valid, desc_fill
  );

  modport port(
      input entries, written,
      output miss_valid, miss_sid, miss_world,
      input miss_ready,
      input desc_fill_valid, desc_fill
  );
endinterface
