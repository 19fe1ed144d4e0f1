// Walker testbench: memory image, page-table builders and the reference walk
// PTE words are read whole and only some of their fields matter to a helper.
/* verilator lint_off UNUSEDSIGNAL */
package tb_ptw_pkg;

  // PTE flags
  localparam bit [7:0] F_V = 8'h01;
  localparam bit [7:0] F_R = 8'h02;
  localparam bit [7:0] F_W = 8'h04;
  localparam bit [7:0] F_X = 8'h08;
  localparam bit [7:0] F_U = 8'h10;
  localparam bit [7:0] F_G = 8'h20;
  localparam bit [7:0] F_A = 8'h40;
  localparam bit [7:0] F_D = 8'h80;
  localparam bit [7:0] F_POINTER = F_V;
  localparam bit [7:0] F_LEAF = F_V | F_R | F_W | F_X | F_U | F_A | F_D;
  localparam bit [7:0] F_TABLE = F_V | F_R | F_W | F_U | F_A | F_D;

  // Fault causes, as numbered in the specification
  localparam int C_NONE = 0;
  localparam int C_ADDRESS = 3;
  localparam int C_INVALID = 4;
  localparam int C_RESERVED = 5;
  localparam int C_ACCESS_FLAG = 6;
  localparam int C_DIRTY = 7;
  localparam int C_PERMISSION = 8;
  localparam int C_BUS = 9;

  // Memory image, 64-bit words by word address, and injected read errors
  bit [63:0] mem[bit [36:0]];
  bit [1:0] read_error[bit [36:0]];

  // Table-port model settings and counters
  int latency_min = 50;
  int latency_max = 400;
  int ar_ready_percent = 70;
  int reads;
  int outstanding;
  int max_outstanding;

  typedef struct {
    longint cycle;
    int id;
    bit [39:0] addr;
    int len;
    bit [2:0] prot;
  } ar_record_t;
  ar_record_t ar_log[$];

  function automatic bit [63:0] mem_read(bit [39:0] addr);
    return mem.exists(addr[39:3]) ? mem[addr[39:3]] : 64'h0;
  endfunction

  function automatic void mem_write(bit [39:0] addr, bit [63:0] data);
    mem[addr[39:3]] = data;
  endfunction

  function automatic bit [1:0] error_of(bit [39:0] addr);
    return read_error.exists(addr[39:3]) ? read_error[addr[39:3]] : 2'b00;
  endfunction

  function automatic void inject_error(bit [39:0] addr, bit [1:0] resp);
    read_error[addr[39:3]] = resp;
  endfunction

  function automatic bit [63:0] make_pte(bit [43:0] ppn, bit [7:0] flags);
    return {10'h0, ppn, 2'b00, flags};
  endfunction

  // Page allocation. Table pages come from the PA bump pointer; guest pages for
  // stage-1 tables and data come from the GPA one.
  bit [27:0] pa_next = 28'h0_0100;
  bit [28:0] gpa_next = 29'h0_0400;

  function automatic bit [27:0] alloc_pa(int pages = 1, int align = 1);
    bit [27:0] page;
    page = ((pa_next + 28'(align) - 1) / 28'(align)) * 28'(align);
    pa_next = page + 28'(pages);
    return page;
  endfunction

  function automatic bit [28:0] alloc_gpa(int pages = 1, int align = 1);
    bit [28:0] page;
    page = ((gpa_next + 29'(align) - 1) / 29'(align)) * 29'(align);
    gpa_next = page + 29'(pages);
    return page;
  endfunction

  // Translation context of a test stream
  typedef struct {
    bit world;
    bit s1_enable;
    bit s2_enable;
    bit [13:0] vmid;
    bit [15:0] asid;
    bit [28:0] s1_root;
    bit [27:0] s2_root;
  } tctx_t;

  // Stage-1 table pages of a nested context, by (stage-2 root, guest page)
  bit [27:0] table_pa[bit [56:0]];

  function automatic int index_of(bit [40:0] addr, int level, bit s2_root_level);
    if (s2_root_level) return int'(addr[40:30]);
    return int'((addr >> (12 + 9 * level)) & 41'h1ff);
  endfunction

  // Stage-2 mapping of one guest page range, creating pointer tables on the way
  function automatic void s2_map(tctx_t c, bit [28:0] gpa_page, bit [27:0] pa_page, int level,
                                 bit [7:0] flags);
    bit [39:0] table_addr;
    bit [39:0] entry_addr;
    bit [63:0] entry;
    bit [40:0] gpa;
    gpa = {gpa_page, 12'h0};
    table_addr = {c.s2_root[27:2], 14'h0};
    for (int l = 2; l > level; l--) begin
      entry_addr = table_addr + 40'(index_of(gpa, l, l == 2) * 8);
      entry = mem_read(entry_addr);
      if (!(entry[0] && entry[3:1] == 3'b000)) begin
        entry = make_pte(44'(alloc_pa()), F_POINTER);
        mem_write(entry_addr, entry);
      end
      table_addr = {entry[37:10], 12'h0};
    end
    entry_addr = table_addr + 40'(index_of(gpa, level, level == 2) * 8);
    mem_write(entry_addr, make_pte(44'(pa_page), flags));
  endfunction

  // PA of the stage-2 PTE at a level for a GPA, following the built tables
  function automatic bit [39:0] s2_pte_addr(tctx_t c, bit [40:0] gpa, int level);
    bit [39:0] table_addr;
    bit [63:0] entry;
    table_addr = {c.s2_root[27:2], 14'h0};
    for (int l = 2; l > level; l--) begin
      entry = mem_read(table_addr + 40'(index_of(gpa, l, l == 2) * 8));
      table_addr = {entry[37:10], 12'h0};
    end
    return table_addr + 40'(index_of(gpa, level, level == 2) * 8);
  endfunction

  function automatic bit [39:0] s1_table_addr(tctx_t c, bit [28:0] table_page);
    if (!c.s2_enable) return {table_page[27:0], 12'h0};
    return {table_pa[{c.s2_root, table_page}], 12'h0};
  endfunction

  // A new stage-1 table page, mapped by stage 2 when that is enabled
  function automatic bit [28:0] new_s1_table(tctx_t c);
    bit [28:0] guest;
    bit [27:0] page;
    page = alloc_pa();
    if (!c.s2_enable) return {1'b0, page};
    guest = alloc_gpa();
    s2_map(c, guest, page, 0, F_TABLE);
    table_pa[{c.s2_root, guest}] = page;
    return guest;
  endfunction

  function automatic tctx_t new_ctx(bit world, bit s1_enable, bit s2_enable, bit [13:0] vmid,
                                    bit [15:0] asid);
    tctx_t c;
    c.world = world;
    c.s1_enable = s1_enable;
    c.s2_enable = s2_enable;
    c.vmid = vmid;
    c.asid = asid;
    c.s2_root = s2_enable ? alloc_pa(4, 4) : 28'h0;
    c.s1_root = 29'h0;
    if (s1_enable) c.s1_root = new_s1_table(c);
    return c;
  endfunction

  // Stage-1 mapping of one VA page range to a GPA (or PA) page
  function automatic void s1_map(tctx_t c, bit [28:0] va_page, bit [43:0] out_page, int level,
                                 bit [7:0] flags, bit [7:0] pointer_flags = F_POINTER);
    bit [28:0] table_page;
    bit [39:0] entry_addr;
    bit [63:0] entry;
    bit [40:0] va;
    va = {va_page, 12'h0};
    table_page = c.s1_root;
    for (int l = 2; l > level; l--) begin
      entry_addr = s1_table_addr(c, table_page) + 40'(index_of(va, l, 0) * 8);
      entry = mem_read(entry_addr);
      if (!(entry[0] && entry[3:1] == 3'b000)) begin
        entry = make_pte(44'(new_s1_table(c)), pointer_flags);
        mem_write(entry_addr, entry);
      end
      table_page = entry[38:10];
    end
    entry_addr = s1_table_addr(c, table_page) + 40'(index_of(va, level, 0) * 8);
    mem_write(entry_addr, make_pte(out_page, flags));
  endfunction

  // PA of the stage-1 PTE at a level for a VA, following the built tables
  function automatic bit [39:0] s1_pte_addr(tctx_t c, bit [40:0] va, int level);
    bit [28:0] table_page;
    bit [63:0] entry;
    table_page = c.s1_root;
    for (int l = 2; l > level; l--) begin
      entry = mem_read(s1_table_addr(c, table_page) + 40'(index_of(va, l, 0) * 8));
      table_page = entry[38:10];
    end
    return s1_table_addr(c, table_page) + 40'(index_of(va, level, 0) * 8);
  endfunction

  // GPA of the stage-1 PTE at a level (the address its stage-2 fault reports)
  function automatic bit [40:0] s1_pte_gpa(tctx_t c, bit [40:0] va, int level);
    bit [28:0] table_page;
    bit [63:0] entry;
    table_page = c.s1_root;
    for (int l = 2; l > level; l--) begin
      entry = mem_read(s1_table_addr(c, table_page) + 40'(index_of(va, l, 0) * 8));
      table_page = entry[38:10];
    end
    return {table_page, 12'h0} + 41'(index_of(va, level, 0) * 8);
  endfunction

  // Reference walk, written from the specification's walk order and checks
  typedef struct {
    int cause;
    int stage;
    bit implicit;
    bit [40:0] gpa;
    bit [27:0] ppn;
    int size;
    int s1_size;
    bit is_global;
    bit r;
    bit w;
    bit x;
    bit u;
    bit d;
    int reads;
  } result_t;

  function automatic int pte_cause(bit [63:0] entry, bit [1:0] error, int level, bit stage2,
                                   bit s2_enable, bit implicit);
    bit v, r, w, x, u, a, d;
    bit leaf;
    bit [43:0] ppn;
    v = entry[0];
    r = entry[1];
    w = entry[2];
    x = entry[3];
    u = entry[4];
    a = entry[6];
    d = entry[7];
    ppn = entry[53:10];
    leaf = r || w || x;
    if (error[1]) return C_BUS;
    if (!v || (w && !r)) return C_INVALID;
    if (entry[63:54] != 0) return C_RESERVED;
    if (!leaf && level == 0) return C_INVALID;
    if (!leaf && (d || a || u)) return C_RESERVED;
    if (leaf && level > 0 && (ppn & ((44'h1 << (9 * level)) - 1)) != 0) return C_INVALID;
    if (stage2 || !s2_enable) begin
      if (ppn >= (44'h1 << 28)) return C_ADDRESS;
    end else if (ppn >= (44'h1 << 29)) return C_ADDRESS;
    if (leaf && !a) return C_ACCESS_FLAG;
    if (stage2 && leaf && !u) return C_PERMISSION;
    if (stage2 && leaf && implicit && !r) return C_PERMISSION;
    return C_NONE;
  endfunction

  // Stage-2 translation; returns 0 and fills the fault on failure
  function automatic bit model_s2(tctx_t c, bit [40:0] gpa, bit implicit, ref result_t res,
                                  output bit [27:0] pa_page, output int size,
                                  output bit [3:0] rwxd);
    bit [39:0] table_addr;
    bit [39:0] entry_addr;
    bit [63:0] entry;
    int cause;
    table_addr = {c.s2_root[27:2], 14'h0};
    pa_page = '0;
    size = 0;
    rwxd = '0;
    for (int level = 2; level >= 0; level--) begin
      entry_addr = table_addr + 40'(index_of(gpa, level, level == 2) * 8);
      entry = mem_read(entry_addr);
      res.reads++;
      cause = pte_cause(entry, error_of(entry_addr), level, 1, 1, implicit);
      if (cause != C_NONE) begin
        res.cause = cause;
        res.stage = 2;
        res.implicit = implicit;
        res.gpa = gpa;
        return 0;
      end
      if (entry[3:1] != 3'b000) begin
        bit [43:0] low_mask;
        low_mask = (44'h1 << (9 * level)) - 1;
        pa_page = 28'((entry[53:10] & ~low_mask) | (44'(gpa[40:12]) & low_mask));
        size = level;
        rwxd = {entry[1], entry[2], entry[3], entry[7]};
        return 1;
      end
      table_addr = {entry[37:10], 12'h0};
    end
    return 0;
  endfunction

  function automatic bit allows(bit r, bit w, bit x, bit write, bit exec);
    if (write) return w;
    if (exec) return x;
    return r;
  endfunction

  function automatic result_t model_walk(tctx_t c, bit [40:0] va, bit write, bit exec, bit priv,
                                         bit no_merge);
    result_t res;
    bit s1_r, s1_w, s1_x, s1_u, s1_d;
    bit [3:0] s2_rwxd;
    int s1_size;
    int s2_size;
    bit [28:0] gpa_page;
    bit [27:0] pa_page;
    bit [40:0] final_gpa;
    res = '{default: 0};
    {s1_r, s1_w, s1_x, s1_u, s1_d} = 5'b11111;
    s2_rwxd = 4'b1111;
    s1_size = 2;
    s2_size = 2;
    final_gpa = va;

    if (!c.s1_enable && !c.s2_enable) begin
      if (va[40]) begin
        res.cause = C_ADDRESS;
        return res;
      end
      pa_page = va[39:12];
    end else begin
      if (c.s1_enable) begin
        bit [28:0] table_page;
        if (va[40] != va[38] || va[39] != va[38] || (!c.s2_enable && c.s1_root[28])) begin
          res.cause = C_ADDRESS;
          res.stage = 1;
          return res;
        end
        table_page = c.s1_root;
        for (int level = 2; level >= 0; level--) begin
          bit [40:0] entry_gpa;
          bit [39:0] entry_addr;
          bit [63:0] entry;
          int cause;
          entry_gpa = {table_page, 12'h0} + 41'(index_of(va, level, 0) * 8);
          if (c.s2_enable) begin
            bit [27:0] table_frame;
            int table_size;
            bit [3:0] table_rwxd;
            if (!model_s2(c, entry_gpa, 1, res, table_frame, table_size, table_rwxd)) return res;
            entry_addr = {table_frame, entry_gpa[11:0]};
          end else begin
            entry_addr = entry_gpa[39:0];
          end
          entry = mem_read(entry_addr);
          res.reads++;
          cause = pte_cause(entry, error_of(entry_addr), level, 0, c.s2_enable, 0);
          if (cause != C_NONE) begin
            res.cause = cause;
            res.stage = 1;
            return res;
          end
          res.is_global |= entry[5];
          if (entry[3:1] != 3'b000) begin
            bit [43:0] low_mask;
            low_mask = (44'h1 << (9 * level)) - 1;
            gpa_page = 29'((entry[53:10] & ~low_mask) | (44'(va[40:12]) & low_mask));
            s1_size = level;
            {s1_r, s1_w, s1_x, s1_u, s1_d} = {entry[1], entry[2], entry[3], entry[4], entry[7]};
            break;
          end
          table_page = entry[38:10];
        end
        final_gpa = {gpa_page, va[11:0]};
        pa_page   = gpa_page[27:0];
      end
      if (c.s2_enable) begin
        if (!model_s2(c, final_gpa, 0, res, pa_page, s2_size, s2_rwxd)) return res;
      end
    end

    res.ppn = pa_page;
    res.size = (s1_size < s2_size) ? s1_size : s2_size;
    res.s1_size = c.s1_enable ? s1_size : res.size;
    res.is_global = c.s1_enable && res.is_global;
    res.r = s1_r && s2_rwxd[3];
    res.w = s1_w && s2_rwxd[2];
    res.x = s1_x && s2_rwxd[1];
    res.u = s1_u;
    res.d = s1_d && s2_rwxd[0];

    if (no_merge) begin
      if (c.s1_enable && !priv && !s1_u) begin
        res.cause = C_PERMISSION;
        res.stage = 1;
      end else if (c.s1_enable && !allows(s1_r, s1_w, s1_x, write, exec)) begin
        res.cause = C_PERMISSION;
        res.stage = 1;
      end else if (c.s1_enable && write && !s1_d) begin
        res.cause = C_DIRTY;
        res.stage = 1;
      end else if (c.s2_enable && !allows(s2_rwxd[3], s2_rwxd[2], s2_rwxd[1], write, exec)) begin
        res.cause = C_PERMISSION;
        res.stage = 2;
        res.gpa   = final_gpa;
      end else if (c.s2_enable && write && !s2_rwxd[0]) begin
        res.cause = C_DIRTY;
        res.stage = 2;
        res.gpa   = final_gpa;
      end
    end
    return res;
  endfunction

endpackage
