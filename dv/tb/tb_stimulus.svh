// Page tables, streams and random traffic for the random tests

localparam bit [7:0] PTE_V = 8'h01;
localparam bit [7:0] PTE_R = 8'h02;
localparam bit [7:0] PTE_W = 8'h04;
localparam bit [7:0] PTE_X = 8'h08;
localparam bit [7:0] PTE_U = 8'h10;
localparam bit [7:0] PTE_G = 8'h20;
localparam bit [7:0] PTE_A = 8'h40;
localparam bit [7:0] PTE_D = 8'h80;
localparam bit [7:0] LEAF_GOOD = PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D;

// Data pages live below the table pool
localparam bit [40:0] DATA_LIMIT = 41'h80_0000_0000;

typedef struct {
  bit world;
  bit [7:0] sid;
  bit s1en;
  bit s2en;
  bit [27:0] s2root;
  bit [28:0] s1root;
} stream_t;

// A 4 KiB page that requests may use, and the stream whose page tables decide its outcome
typedef struct {
  int stream;
  bit world;
  bit [7:0] sid;
  bit [40:0] base;
} window_t;

typedef struct {
  int stream;
  bit [40:0] base;
  bit [40:0] target;
  int unsigned size;
} region_t;

stream_t streams[$];
window_t windows[$];
region_t regions[$];
bit [39:0] strtab_base[2] = '{40'h0, 40'h0};
bit slot_taken[bit [63:0]];
bit stage2_mapped[bit [63:0]];

function automatic bit [40:0] page_bytes(int unsigned size);
  return 41'(1) << (12 + 9 * size);
endfunction

function automatic bit [40:0] canonical(bit [40:0] va);
  return {{2{va[38]}}, va[38:0]};
endfunction

function automatic void clear_stimulus();
  streams.delete();
  windows.delete();
  regions.delete();
  slot_taken.delete();
  stage2_mapped.delete();
  strtab_base = '{40'h0, 40'h0};
endfunction

// Stream table and CTRL of one world
task automatic setup_world(bit world, bit [2:0] ctrl, int unsigned size = 256);
  if (strtab_base[world] == '0) strtab_base[world] = model::alloc_page(2);
  apb_write(world, kt_ref_pkg::REG_STRTAB_BASE_LO, {strtab_base[world][31:5], 5'b0});
  apb_write(world, kt_ref_pkg::REG_STRTAB_BASE_HI, {24'h0, strtab_base[world][39:32]});
  apb_write(world, kt_ref_pkg::REG_STRTAB_SIZE, size);
  apb_write(world, kt_ref_pkg::REG_CTRL, {29'h0, ctrl});
endtask

function automatic int add_stream(bit world, bit [7:0] sid, bit s1en, bit s2en, bit pfen,
                                  bit [2:0] pfdist, bit [15:0] asid, bit [13:0] vmid);
  stream_t stream;
  stream.world = world;
  stream.sid = sid;
  stream.s1en = s1en;
  stream.s2en = s2en;
  stream.s2root = s2en ? model::new_s2_root() : '0;
  stream.s1root = s1en ? model::new_s1_root(s2en, stream.s2root) : '0;
  model::set_descriptor(world, sid, kt_ref_pkg::desc_w0(1'b1, s1en, s2en, pfen, pfdist, asid, vmid),
                        {35'h0, stream.s1root}, {36'h0, stream.s2root});
  streams.push_back(stream);
  return streams.size() - 1;
endfunction

// A stream that is not permitted: V clear, or a stream ID beyond STRTAB_SIZE
function automatic void add_refused_stream(bit world, bit [7:0] sid, bit descriptor_invalid);
  window_t window;
  if (descriptor_invalid) begin
    model::set_descriptor(world, sid, kt_ref_pkg::desc_w0(
                          1'b0, 1'b1, 1'b1, 1'b0, 3'd1, 16'($urandom), 14'($urandom)),
                          64'($urandom), 64'($urandom));
  end
  window.stream = -1;
  window.world = world;
  window.sid = sid;
  window.base = {1'b0, 28'($urandom), 12'h0};
  windows.push_back(window);
endfunction

// A 1 GiB slot of client or guest address space that no other region of the stream uses
function automatic bit [40:0] free_slot(int stream, bit guest);
  bit [63:0] key;
  bit [ 8:0] slot;
  do begin
    slot = 9'($urandom);
    key  = {31'h0, guest, 8'(stream), 15'h0, slot};
  end while (slot_taken.exists(
      key
  ));
  slot_taken[key] = 1'b1;
  return {2'b00, slot, 30'h0};
endfunction

function automatic bit [39:0] random_pa(int unsigned size);
  bit [39:0] pa;
  pa = {1'b0, 27'($urandom), 12'h0} | {1'b0, 7'($urandom), 32'h0};
  return pa & ~(40'(page_bytes(size)) - 1);
endfunction

// Stage-2 page behind one guest page, mapped once per stream
function automatic void map_guest(int stream, bit [40:0] gpa, int unsigned size, bit [7:0] flags);
  bit [63:0] key;
  bit [40:0] page;
  page = gpa & ~(page_bytes(size) - 1);
  key  = {8'(stream), 15'h0, page};
  if (stage2_mapped.exists(key)) return;
  stage2_mapped[key] = 1'b1;
  model::map_s2(streams[stream].s2root, page, random_pa(size), size, flags);
endfunction

function automatic void add_window(int stream, bit [40:0] base);
  window_t window;
  window.stream = stream;
  window.world = streams[stream].world;
  window.sid = streams[stream].sid;
  window.base = base;
  windows.push_back(window);
endfunction

// One leaf of the size that the stream's first enabled stage translates with, a few 4 KiB
// windows in it, and the stage-2 pages behind those windows. With base_in set the region goes
// at that client address, which must be free in the stream.
function automatic int add_region(int stream, int unsigned s1size, int unsigned s2size,
                                  int unsigned window_count, bit [7:0] flags1, bit [7:0] flags2,
                                  bit [40:0] base_in = '1);
  stream_t st;
  region_t region;
  int unsigned size;
  bit [40:0] bytes;
  st = streams[stream];
  size = st.s1en ? s1size : (st.s2en ? s2size : 2);
  bytes = page_bytes(size);

  if (base_in != '1) begin
    region.base = base_in;
  end else begin
    region.base = free_slot(stream, 1'b0) | ({11'h0, 30'($urandom)} & ~(bytes - 1) & 41'h3fff_ffff);
    if (st.s1en) region.base = canonical(region.base);
  end
  region.size   = size;
  region.stream = stream;

  if (st.s1en) begin
    if (st.s2en) begin
      region.target = free_slot(stream, 1'b1) |
          ({11'h0, 30'($urandom)} & ~(bytes - 1) & 41'h3fff_ffff);
    end else begin
      region.target = {1'b0, random_pa(size)};
    end
    model::map_s1(st.s1root, st.s2en, st.s2root, region.base, region.target, s1size, flags1);
  end else if (st.s2en) begin
    region.target = region.base;
    map_guest(stream, region.base, s2size, flags2);
  end else begin
    region.target = region.base;
  end

  for (int i = 0; i < int'(window_count); i++) begin
    bit [40:0] offset;
    offset = {11'h0, 30'($urandom)} & (bytes - 1) & ~41'hfff;
    add_window(stream, region.base + offset);
    if (st.s1en && st.s2en) map_guest(stream, region.target + offset, s2size, flags2);
  end
  regions.push_back(region);
  return regions.size() - 1;
endfunction

// The same client pages in another stream, with fresh targets, and windows at the same offsets
function automatic void mirror_region(int index, int stream, int unsigned s1size,
                                      int unsigned s2size, bit [7:0] flags1, bit [7:0] flags2);
  region_t source;
  int copy;
  bit [40:0] bytes;
  source = regions[index];
  if (source.stream == stream) return;
  slot_taken[{31'h0, 1'b0, 8'(stream), 15'h0, source.base[38:30]}] = 1'b1;
  copy = add_region(stream, s1size, s2size, 0, flags1, flags2, source.base);
  bytes = page_bytes(source.size);
  for (int i = 0; i < windows.size(); i++) begin
    if (windows[i].stream == source.stream && windows[i].base >= source.base &&
        windows[i].base < source.base + bytes) begin
      bit [40:0] offset;
      offset = windows[i].base - source.base;
      add_window(stream, windows[i].base);
      if (streams[stream].s1en && streams[stream].s2en) begin
        map_guest(stream, regions[copy].target + offset, s2size, flags2);
      end
    end
  end
endfunction

// Windows whose walks end early: an empty slot, and pages next to mapped ones
function automatic void add_probe_windows(int stream, int unsigned count);
  for (int i = 0; i < int'(count); i++) begin
    bit [40:0] base;
    if (regions.size() != 0 && chance(60)) begin
      region_t region;
      region = regions[$urandom_range(regions.size()-1)];
      if (region.stream != stream) continue;
      base = (region.base & ~41'h3fff_ffff) | ({11'h0, 30'($urandom)} & ~41'hfff);
      if (streams[stream].s1en) base = canonical(base);
    end else begin
      base = {2'b00, 39'($urandom)} & ~41'hfff;
      if (streams[stream].s1en) base = canonical(base);
      else if (!streams[stream].s2en && chance(30)) base[40] = 1'b1;
    end
    add_window(stream, base);
  end
endfunction

// PTE of a region's leaf, or of the pointer above it
function automatic bit [39:0] region_pte(region_t region, int unsigned level);
  stream_t st;
  st = streams[region.stream];
  if (st.s1en) return model::pte_addr_s1(st.s1root, st.s2en, st.s2root, region.base, level);
  return model::pte_addr_s2(st.s2root, region.base, level);
endfunction

// Corrupt the leaf or the top pointer of a region in one of the ways the spec lists
function automatic void corrupt_region(int index, int kind = -1);
  region_t region;
  bit [39:0] entry;
  bit [63:0] pte;
  int unsigned level;
  region = regions[index];
  if (!streams[region.stream].s1en && !streams[region.stream].s2en) return;
  level = region.size;
  entry = region_pte(region, level);
  pte   = model::mem_read64(entry);
  if (kind < 0) kind = $urandom_range(4);
  case (kind)
    0: pte[54+$urandom_range(9)] = 1'b1;
    1: begin
      if (level > 0) pte[10] = 1'b1;
      else pte[63] = 1'b1;
    end
    2: pte[39+$urandom_range(14)] = 1'b1;
    3: begin
      if (level < 2) begin
        entry = region_pte(region, 2);
        pte   = model::mem_read64(entry) | 64'(chance(50) ? PTE_A : PTE_U);
      end else begin
        pte[1] = 1'b0;
        pte[2] = 1'b1;
      end
    end
    default: pte[0] = 1'b0;
  endcase
  model::write_pte_raw(entry, pte);
endfunction

// Bus errors on one PTE read of a region, or on a stream descriptor
function automatic void break_region_read(int index);
  region_t region;
  stream_t st;
  bit [39:0] entry;
  region = regions[index];
  st = streams[region.stream];
  if (st.s2en && (!st.s1en || chance(50))) begin
    entry = {st.s2root[27:2], 14'h0} + {26'h0, region.target[40:30], 3'b000};
  end else if (st.s1en) begin
    entry = region_pte(region, $urandom_range(2, region.size));
  end else begin
    return;
  end
  model::inject_table_error(entry, chance(50) ? RESP_SLVERR : RESP_DECERR);
endfunction

function automatic void break_descriptor(int stream);
  model::inject_table_error(
      strtab_base[streams[stream].world] + 40'(32 * streams[stream].sid) + 40'(8 * $urandom_range(3
      )), chance(50) ? RESP_SLVERR : RESP_DECERR);
endfunction

// Leaf flags: mostly good, sometimes missing one of the bits a walk or an access needs
function automatic bit [7:0] leaf_flags(int unsigned bad_percent, bit stage2);
  bit [7:0] flags;
  flags = LEAF_GOOD | (chance(30) ? PTE_X : 8'h0) | (!stage2 && chance(20) ? PTE_G : 8'h0);
  if (chance(bad_percent)) begin
    case ($urandom_range(
        stage2 ? 5 : 6
    ))
      0: flags &= ~PTE_A;
      1: flags &= ~PTE_D;
      2: flags &= ~PTE_W;
      3: flags = (flags & ~PTE_R) | PTE_W;
      4: flags &= ~PTE_V;
      5: flags &= stage2 ? ~PTE_U : ~PTE_R;
      default: flags &= ~PTE_U;
    endcase
  end
  return flags;
endfunction

function automatic request_t random_request(window_t window, int unsigned ids, bit write);
  return util::random_request(window.world, window.sid, window.base, ids, write);
endfunction

// Random traffic over a set of windows and ports, in chunks with pauses between them
task automatic random_traffic(int unsigned count, bit [3:0] port_mask, int unsigned ids,
                              int unsigned write_percent, int first_window = 0,
                              int last_window = -1, int unsigned pause = 200);
  int unsigned queued;
  if (last_window < 0) last_window = windows.size() - 1;
  queued = 0;
  while (queued < count) begin
    int unsigned chunk;
    chunk = $urandom_range(32, 1);
    for (int i = 0; i < int'(chunk) && queued < count; i++) begin
      int port;
      bit write;
      do port = $urandom_range(PORTS - 1); while (!port_mask[port]);
      write = chance(write_percent);
      void'(queue_request(
          port,
          write,
          random_request(
              windows[$urandom_range(last_window, first_window)], ids, write)
      ));
      queued++;
    end
    repeat ($urandom_range(pause)) @(posedge clk);
  end
endtask
