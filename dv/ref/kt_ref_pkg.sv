// Transaction-level reference model of Keene-TLB translation and registers
package kt_ref_pkg;

  // Fault causes
  localparam int unsigned CAUSE_NONE = 0;
  localparam int unsigned CAUSE_STREAM = 1;
  localparam int unsigned CAUSE_DESC_ACCESS = 2;
  localparam int unsigned CAUSE_ADDRESS = 3;
  localparam int unsigned CAUSE_INVALID = 4;
  localparam int unsigned CAUSE_RESERVED = 5;
  localparam int unsigned CAUSE_ACCESS_FLAG = 6;
  localparam int unsigned CAUSE_DIRTY = 7;
  localparam int unsigned CAUSE_PERMISSION = 8;
  localparam int unsigned CAUSE_BUS = 9;

  // PTE flags
  localparam bit [7:0] PTE_V = 8'h01;
  localparam bit [7:0] PTE_R = 8'h02;
  localparam bit [7:0] PTE_W = 8'h04;
  localparam bit [7:0] PTE_X = 8'h08;
  localparam bit [7:0] PTE_U = 8'h10;
  localparam bit [7:0] PTE_G = 8'h20;
  localparam bit [7:0] PTE_A = 8'h40;
  localparam bit [7:0] PTE_D = 8'h80;

  // Page sizes for the builder
  localparam int unsigned SIZE_4K = 0;
  localparam int unsigned SIZE_2M = 1;
  localparam int unsigned SIZE_1G = 2;

  // Register offsets
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_STRTAB_BASE_LO = 12'h010;
  localparam bit [11:0] REG_STRTAB_BASE_HI = 12'h014;
  localparam bit [11:0] REG_STRTAB_SIZE = 12'h018;
  localparam bit [11:0] REG_CMD_ADDR = 12'h020;
  localparam bit [11:0] REG_CMD_CTX = 12'h024;
  localparam bit [11:0] REG_CMD_OP = 12'h028;
  localparam bit [11:0] REG_CMD_STATUS = 12'h02C;
  localparam bit [11:0] REG_SYNC_COUNT = 12'h030;
  localparam bit [11:0] REG_FQ_BASE_LO = 12'h040;
  localparam bit [11:0] REG_FQ_BASE_HI = 12'h044;
  localparam bit [11:0] REG_FQ_SIZE = 12'h048;
  localparam bit [11:0] REG_FQ_PROD = 12'h04C;
  localparam bit [11:0] REG_FQ_CONS = 12'h050;
  localparam bit [11:0] REG_FQ_STATUS = 12'h054;
  localparam bit [11:0] REG_CLOCK_GATE = 12'h100;
  localparam bit [11:0] REG_QCH_CTRL = 12'h104;

  localparam bit [31:0] ID_VALUE = 32'h4B54_0100;
  localparam bit [2:0] CTRL_ENABLE = 3'b001;
  localparam bit [2:0] CTRL_PF_ENABLE = 3'b010;
  localparam bit [2:0] CTRL_FQ_ENABLE = 3'b100;
  localparam int unsigned CMD_QUEUE_ENTRIES = 8;
  localparam bit [3:0] OP_INV_ALL = 4'd8;
  localparam bit [3:0] OP_SYNC = 4'd9;

  // Builder memory layout. Table pages come from the top half of the PA space and data pages
  // used by tests stay below it. With stage 2 on, a table page is seen by the guest at its PA
  // plus TABLE_GPA_OFFSET, so tests must keep their own guest pages below that range.
  localparam bit [39:0] TABLE_POOL_BASE = 40'h80_0000_0000;
  localparam bit [40:0] TABLE_GPA_OFFSET = 41'h100_0000_0000;
  localparam bit [7:0] TABLE_S2_FLAGS = PTE_V | PTE_R | PTE_U | PTE_A;

  typedef struct {
    bit fault;
    int unsigned cause;
    int unsigned stage;
    bit implicit;
    bit [40:0] gpa;
    bit [39:0] pa;
    int unsigned reads;
  } result_t;

  // Memory image shared by the table-port model, 64-bit words by byte address
  bit [63:0] mem[bit [39:0]];
  bit [1:0] table_errors[bit [39:0]];
  bit [39:0] next_table_page = TABLE_POOL_BASE;

  // Register mirror, index 0 secure and 1 normal
  bit [2:0] ctrl[2];
  bit ring_reset_seen[2];
  bit [39:5] strtab_base[2];
  bit [8:0] strtab_size[2];
  bit [28:0] cmd_addr[2];
  bit [29:0] cmd_ctx[2];
  bit cmd_error[2];
  bit [39:5] fq_base[2];
  bit [3:0] fq_size[2];
  // The producer index advances when the testbench sees an OKAY record write
  bit [15:0] fq_prod[2];
  bit [15:0] fq_cons[2];
  bit [1:0] fq_status[2];
  bit [6:0] clock_gate;
  bit qch_accept_enable;

  function automatic bit [63:0] mem_read64(bit [39:0] addr);
    return mem.exists({addr[39:3], 3'b000}) ? mem[{addr[39:3], 3'b000}] : 64'h0;
  endfunction

  function automatic void mem_write64(bit [39:0] addr, bit [63:0] data);
    mem[{addr[39:3], 3'b000}] = data;
  endfunction

  function automatic void inject_table_error(bit [39:0] addr, bit [1:0] resp);
    if (resp == 2'b00) table_errors.delete({addr[39:3], 3'b000});
    else table_errors[{addr[39:3], 3'b000}] = resp;
  endfunction

  function automatic bit [1:0] table_resp(bit [39:0] addr);
    return table_errors.exists({addr[39:3], 3'b000}) ? table_errors[{addr[39:3], 3'b000}] : 2'b00;
  endfunction

  function automatic void reset_model();
    mem.delete();
    table_errors.delete();
    next_table_page = TABLE_POOL_BASE;
    for (int world = 0; world < 2; world++) begin
      ctrl[world] = '0;
      ring_reset_seen[world] = 1'b0;
      strtab_base[world] = '0;
      strtab_size[world] = '0;
      cmd_addr[world] = '0;
      cmd_ctx[world] = '0;
      cmd_error[world] = 1'b0;
      fq_base[world] = '0;
      fq_size[world] = '0;
      fq_prod[world] = '0;
      fq_cons[world] = '0;
      fq_status[world] = '0;
    end
    clock_gate = '0;
    qch_accept_enable = 1'b0;
  endfunction

  // Registers

  function automatic bit [31:0] lane_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    return (old & ~lane_mask(strb)) | (data & lane_mask(strb));
  endfunction

  // Unaligned offsets are taken as outside the map
  function automatic bit register_exists(bit world, bit [11:0] addr);
    case (addr)
      REG_ID, REG_CTRL, REG_STATUS, REG_STRTAB_BASE_LO, REG_STRTAB_BASE_HI, REG_STRTAB_SIZE,
      REG_CMD_ADDR, REG_CMD_CTX, REG_CMD_OP, REG_CMD_STATUS, REG_SYNC_COUNT, REG_FQ_BASE_LO,
      REG_FQ_BASE_HI, REG_FQ_SIZE, REG_FQ_PROD, REG_FQ_CONS, REG_FQ_STATUS:
      return 1'b1;
      REG_CLOCK_GATE, REG_QCH_CTRL: return world == 1'b0;
      default: return 1'b0;
    endcase
  endfunction

  // Fault queue indexes and interrupts

  function automatic bit [15:0] fq_index_mask(bit world);
    return 16'((17'd1 << fq_size[world]) - 17'd1);
  endfunction

  // Level of each world's interrupt once the registers have been stable for two cycles
  function automatic bit irq_expected(bit world);
    return (ctrl[world] & CTRL_FQ_ENABLE) != '0 &&
        ((fq_prod[world] ^ fq_cons[world]) & fq_index_mask(world)) != '0;
  endfunction

  // Page-table entries

  function automatic bit [63:0] make_pte(bit [43:0] ppn, bit [7:0] flags);
    return {10'b0, ppn, 2'b00, flags};
  endfunction

  function automatic bit is_pointer(bit [63:0] pte);
    return pte[0] && pte[3:1] == 3'b000;
  endfunction

  // PTE checks in the order of the fault list, returning CAUSE_NONE when the entry is usable.
  // The bus check comes before this and the access checks after the walk.
  function automatic int unsigned check_pte(bit [63:0] pte, int level, bit stage2, bit s2en,
                                            bit implicit, output bit leaf);
    bit [43:0] ppn;
    bit [43:0] low_mask;
    ppn  = pte[53:10];
    leaf = pte[1] || pte[2] || pte[3];

    if (!pte[0] || (pte[2] && !pte[1])) return CAUSE_INVALID;
    if (pte[63:54] != '0) return CAUSE_RESERVED;
    if (!leaf && level == 0) return CAUSE_INVALID;
    if (!leaf && (pte[7] || pte[6] || pte[4])) return CAUSE_RESERVED;

    low_mask = (44'd1 << (9 * level)) - 44'd1;
    if (leaf && (ppn & low_mask) != '0) return CAUSE_INVALID;

    if (!stage2 && s2en && ppn[43:29] != '0) return CAUSE_ADDRESS;
    if ((stage2 || !s2en) && ppn[43:28] != '0) return CAUSE_ADDRESS;

    if (leaf && !pte[6]) return CAUSE_ACCESS_FLAG;
    if (stage2 && leaf && !pte[4]) return CAUSE_PERMISSION;
    if (stage2 && leaf && implicit && !pte[1]) return CAUSE_PERMISSION;
    return CAUSE_NONE;
  endfunction

  function automatic void set_fault(inout result_t result, input int unsigned cause,
                                    input int unsigned stage, input bit implicit,
                                    input bit [40:0] gpa);
    result.fault = 1'b1;
    result.cause = cause;
    result.stage = stage;
    result.implicit = implicit;
    result.gpa = gpa;
    result.pa = '0;
  endfunction

  // Address inside a page of 4 KiB, 2 MiB or 1 GiB given by the leaf level
  function automatic bit [40:0] page_address(bit [43:0] ppn, int level, bit [40:0] addr);
    bit [63:0] offset_mask;
    offset_mask = (64'd1 << (12 + 9 * level)) - 64'd1;
    return 41'(({8'b0, ppn, 12'b0} & ~offset_mask) | (64'(addr) & offset_mask));
  endfunction

  function automatic bit access_allowed(bit [7:0] flags, bit write, bit exec);
    if (write) return flags[2];
    if (exec) return flags[3];
    return flags[1];
  endfunction

  // Translation

  // Stream descriptors

  function automatic bit [63:0] desc_w0(bit v, bit s1en, bit s2en, bit pfen, bit [2:0] pfdist,
                                        bit [15:0] asid, bit [13:0] vmid);
    return {18'b0, vmid, asid, 9'b0, pfdist, pfen, s2en, s1en, v};
  endfunction

  function automatic void set_descriptor(bit world, bit [7:0] sid, bit [63:0] w0, bit [63:0] w1,
                                         bit [63:0] w2);
    bit [39:0] desc_addr;
    desc_addr = {strtab_base[world], 5'b0} + 40'(sid) * 32;
    mem_write64(desc_addr, w0);
    mem_write64(desc_addr + 40'd8, w1);
    mem_write64(desc_addr + 40'd16, w2);
    mem_write64(desc_addr + 40'd24, 64'h0);
  endfunction

  function automatic bit [39:0] descriptor_addr(bit world, bit [7:0] sid);
    return {strtab_base[world], 5'b0} + 40'(sid) * 32;
  endfunction

  // Page-table builder

  function automatic bit [39:0] alloc_page(int unsigned pages = 1);
    bit [39:0] page;
    page = next_table_page;
    next_table_page = next_table_page + 40'(pages) * 40'h1000;
    if (next_table_page < page || next_table_page == '0)
      $error("kt_ref_pkg: table pool exhausted after %0d pages", pages);
    return page;
  endfunction

  function automatic bit [27:0] new_s2_root();
    bit [39:0] root;
    next_table_page = (next_table_page + 40'h3FFF) & ~40'h3FFF;
    root = alloc_page(4);
    return root[39:12];
  endfunction

  function automatic void write_pte_raw(bit [39:0] pa, bit [63:0] pte);
    mem_write64(pa, pte);
  endfunction

  // A package function is inlined by the simulator at every call site and a class method is
  // compiled once, so the bodies that tests reach from many places live here behind wrappers.
  class model;

    static function automatic void apb_read(bit world, bit [11:0] addr, output bit [31:0] data,
                                            output bit slverr);
      data   = '0;
      slverr = !register_exists(world, addr);
      if (slverr) return;
      case (addr)
        REG_ID: data = ID_VALUE;
        REG_CTRL: data = 32'(ctrl[world]);
        REG_STATUS: data = 32'(ring_reset_seen[world]);
        REG_STRTAB_BASE_LO: data = {strtab_base[world][31:5], 5'b0};
        REG_STRTAB_BASE_HI: data = 32'(strtab_base[world][39:32]);
        REG_STRTAB_SIZE: data = 32'(strtab_size[world]);
        REG_CMD_ADDR: data = 32'(cmd_addr[world]);
        REG_CMD_CTX: data = 32'(cmd_ctx[world]);
        REG_CMD_STATUS: data = {23'b0, cmd_error[world], 4'b0, 4'(CMD_QUEUE_ENTRIES)};
        REG_FQ_BASE_LO: data = {fq_base[world][31:5], 5'b0};
        REG_FQ_BASE_HI: data = 32'(fq_base[world][39:32]);
        REG_FQ_SIZE: data = 32'(fq_size[world]);
        REG_FQ_PROD: data = 32'(fq_prod[world] & fq_index_mask(world));
        REG_FQ_CONS: data = 32'(fq_cons[world]);
        REG_FQ_STATUS: data = 32'(fq_status[world]);
        REG_CLOCK_GATE: data = 32'(clock_gate);
        REG_QCH_CTRL: data = 32'(qch_accept_enable);
        default: data = '0;
      endcase
    endfunction

    // Commands are accepted but have no effect yet, so the queue never fills
    static function automatic void apb_write(bit world, bit [11:0] addr, bit [31:0] data,
                                             bit [3:0] strb, output bit slverr);
      bit [31:0] current;
      bit [31:0] value;
      bit [31:0] written;
      bit unused;

      slverr = !register_exists(world, addr);
      if (slverr) return;
      apb_read(world, addr, current, unused);
      value   = merge(current, data, strb);
      written = data & lane_mask(strb);

      case (addr)
        REG_CTRL: ctrl[world] = value[2:0];
        REG_STATUS: if (written[0]) ring_reset_seen[world] = 1'b0;
        REG_STRTAB_BASE_LO: strtab_base[world][31:5] = value[31:5];
        REG_STRTAB_BASE_HI: strtab_base[world][39:32] = value[7:0];
        REG_STRTAB_SIZE: strtab_size[world] = value[8:0];
        REG_CMD_ADDR: cmd_addr[world] = value[28:0];
        REG_CMD_CTX: cmd_ctx[world] = value[29:0];
        REG_CMD_OP: begin
          if (written[3:0] == 4'd0 || written[3:0] > OP_SYNC) cmd_error[world] = 1'b1;
          if (written[3:0] == OP_INV_ALL && world == 1'b1) cmd_error[world] = 1'b1;
        end
        REG_CMD_STATUS: if (written[8]) cmd_error[world] = 1'b0;
        REG_FQ_BASE_LO: fq_base[world][31:5] = value[31:5];
        REG_FQ_BASE_HI: fq_base[world][39:32] = value[7:0];
        REG_FQ_SIZE: fq_size[world] = value[3:0];
        REG_FQ_CONS: fq_cons[world] = value[15:0];
        REG_FQ_STATUS: fq_status[world] = fq_status[world] & ~written[1:0];
        REG_CLOCK_GATE: clock_gate = value[6:0];
        REG_QCH_CTRL: qch_accept_enable = value[0];
        default: ;
      endcase
    endfunction

    // Sv39x4 walk of one guest address. Returns 0 after recording a stage-2 fault.
    static function automatic bit walk_stage2(bit [27:0] s2root, bit [40:0] gpa, bit implicit,
                                              inout result_t result, output bit [39:0] pa,
                                              output bit [7:0] flags);
      bit [39:0] table_pa;
      bit [39:0] pte_pa;
      bit [63:0] pte;
      bit [10:0] index;
      bit leaf;
      int unsigned cause;

      pa = '0;
      flags = '0;
      table_pa = {s2root[27:2], 2'b00, 12'b0};
      for (int level = 2; level >= 0; level--) begin
        index  = level == 2 ? gpa[40:30] : 11'(gpa[12+9*level+:9]);
        pte_pa = table_pa + 40'(index) * 8;
        result.reads++;
        if (table_resp(pte_pa) != 2'b00) begin
          set_fault(result, CAUSE_BUS, 2, implicit, gpa);
          return 1'b0;
        end

        pte   = mem_read64(pte_pa);
        cause = check_pte(pte, level, 1'b1, 1'b1, implicit, leaf);
        if (cause != CAUSE_NONE) begin
          set_fault(result, cause, 2, implicit, gpa);
          return 1'b0;
        end

        if (leaf) begin
          pa = 40'(page_address(pte[53:10], level, gpa));
          flags = pte[7:0];
          return 1'b1;
        end
        table_pa = {pte[37:10], 12'b0};
      end
      return 1'b0;
    endfunction

    // Sv39 walk, each table address going through stage 2 first when it is enabled.
    // A root page number above the PA range with stage 2 off is taken as an address fault.
    static function automatic bit walk_stage1(bit s2en, bit [28:0] s1root, bit [27:0] s2root,
                                              bit [40:0] va, inout result_t result,
                                              output bit [40:0] target, output bit [7:0] flags);
      bit [40:0] table_addr;
      bit [40:0] pte_gaddr;
      bit [39:0] pte_pa;
      bit [7:0] table_flags;
      bit [63:0] pte;
      bit leaf;
      int unsigned cause;

      target = '0;
      flags  = '0;
      if (!s2en && s1root[28]) begin
        set_fault(result, CAUSE_ADDRESS, 1, 1'b0, '0);
        return 1'b0;
      end

      table_addr = {s1root, 12'b0};
      for (int level = 2; level >= 0; level--) begin
        pte_gaddr = table_addr + 41'(va[12+9*level+:9]) * 8;
        if (s2en) begin
          if (!walk_stage2(s2root, pte_gaddr, 1'b1, result, pte_pa, table_flags)) return 1'b0;
        end else begin
          pte_pa = pte_gaddr[39:0];
        end

        result.reads++;
        if (table_resp(pte_pa) != 2'b00) begin
          set_fault(result, CAUSE_BUS, 1, 1'b0, '0);
          return 1'b0;
        end

        pte   = mem_read64(pte_pa);
        cause = check_pte(pte, level, 1'b0, s2en, 1'b0, leaf);
        if (cause != CAUSE_NONE) begin
          set_fault(result, cause, 1, 1'b0, '0);
          return 1'b0;
        end

        if (leaf) begin
          target = page_address(pte[53:10], level, va);
          flags  = pte[7:0];
          return 1'b1;
        end
        table_addr = {pte[38:10], 12'b0};
      end
      return 1'b0;
    endfunction

    static function automatic result_t translate(bit world, bit [7:0] sid, bit [40:0] addr,
                                                 bit write, bit exec, bit priv);
      result_t result;
      bit [39:0] desc_addr;
      bit [63:0] word0;
      bit [63:0] word1;
      bit [63:0] word2;
      bit s1en;
      bit s2en;
      bit [28:0] s1root;
      bit [27:0] s2root;
      bit [40:0] target;
      bit [39:0] pa;
      bit [7:0] s1_flags;
      bit [7:0] s2_flags;

      result = '{default: 0};

      // Stream selection
      if ((ctrl[world] & CTRL_ENABLE) == '0 || {1'b0, sid} >= strtab_size[world]) begin
        set_fault(result, CAUSE_STREAM, 0, 1'b0, '0);
        return result;
      end
      desc_addr = {strtab_base[world], 5'b0} + 40'(sid) * 32;
      for (int beat = 0; beat < 4; beat++) begin
        if (table_resp(desc_addr + 40'(beat * 8)) != 2'b00) begin
          set_fault(result, CAUSE_DESC_ACCESS, 0, 1'b0, '0);
          return result;
        end
      end
      word0 = mem_read64(desc_addr);
      if (!word0[0]) begin
        set_fault(result, CAUSE_STREAM, 0, 1'b0, '0);
        return result;
      end
      s1en   = word0[1];
      s2en   = word0[2];
      word1  = mem_read64(desc_addr + 40'd8);
      word2  = mem_read64(desc_addr + 40'd16);
      s1root = word1[28:0];
      s2root = {word2[27:2], 2'b00};

      // Address ranges
      if (!s1en && !s2en && addr[40]) begin
        set_fault(result, CAUSE_ADDRESS, 0, 1'b0, '0);
        return result;
      end
      if (s1en && (addr[40] != addr[38] || addr[39] != addr[38])) begin
        set_fault(result, CAUSE_ADDRESS, 1, 1'b0, '0);
        return result;
      end

      // Walks
      target   = addr;
      s1_flags = '0;
      s2_flags = '0;
      if (s1en && !walk_stage1(s2en, s1root, s2root, addr, result, target, s1_flags)) return result;
      if (s2en) begin
        if (!walk_stage2(s2root, target, 1'b0, result, pa, s2_flags)) return result;
      end else begin
        pa = target[39:0];
      end

      // Access checks, stage 1 first
      if (s1en) begin
        if (!priv && !s1_flags[4]) begin
          set_fault(result, CAUSE_PERMISSION, 1, 1'b0, '0);
          return result;
        end
        if (!access_allowed(s1_flags, write, exec)) begin
          set_fault(result, CAUSE_PERMISSION, 1, 1'b0, '0);
          return result;
        end
        if (write && !s1_flags[7]) begin
          set_fault(result, CAUSE_DIRTY, 1, 1'b0, '0);
          return result;
        end
      end
      if (s2en) begin
        if (!access_allowed(s2_flags, write, exec)) begin
          set_fault(result, CAUSE_PERMISSION, 2, 1'b0, target);
          return result;
        end
        if (write && !s2_flags[7]) begin
          set_fault(result, CAUSE_DIRTY, 2, 1'b0, target);
          return result;
        end
      end

      result.pa  = pa;
      result.gpa = s2en ? target : '0;
      return result;
    endfunction

    // Host-side stage-2 lookup that ignores permissions, used to reach guest table pages
    static function automatic bit lookup_stage2(bit [27:0] s2root, bit [40:0] gpa,
                                                output bit [39:0] pa);
      bit [39:0] table_pa;
      bit [63:0] pte;
      bit [10:0] index;

      pa = '0;
      table_pa = {s2root[27:2], 2'b00, 12'b0};
      for (int level = 2; level >= 0; level--) begin
        index = level == 2 ? gpa[40:30] : 11'(gpa[12+9*level+:9]);
        pte   = mem_read64(table_pa + 40'(index) * 8);
        if (!pte[0]) return 1'b0;
        if (!is_pointer(pte)) begin
          pa = 40'(page_address(pte[53:10], level, gpa));
          return 1'b1;
        end
        table_pa = {pte[37:10], 12'b0};
      end
      return 1'b0;
    endfunction

    static function automatic bit [39:0] resolve_table(bit s2en, bit [27:0] s2root,
                                                       bit [40:0] gaddr);
      bit [39:0] pa;
      if (!s2en) return gaddr[39:0];
      if (!lookup_stage2(s2root, gaddr, pa))
        $error("kt_ref_pkg: table at GPA 0x%0h is not mapped by stage 2", gaddr);
      return pa;
    endfunction

    static function automatic void map_s2(bit [27:0] s2root, bit [40:0] gpa, bit [39:0] pa,
                                          int unsigned size, bit [7:0] flags);
      bit [39:0] table_addr;
      bit [39:0] pte_pa;
      bit [39:0] next_table;
      bit [63:0] pte;
      bit [10:0] index;

      if ((pa & ((40'd1 << (12 + 9 * size)) - 1)) != '0 ||
          (gpa & ((41'd1 << (12 + 9 * size)) - 1)) != '0)
        $error("kt_ref_pkg: map_s2 of GPA 0x%0h to PA 0x%0h is not aligned to its size", gpa, pa);

      table_addr = {s2root[27:2], 2'b00, 12'b0};
      for (int level = 2; level >= int'(size); level--) begin
        index  = level == 2 ? gpa[40:30] : 11'(gpa[12+9*level+:9]);
        pte_pa = table_addr + 40'(index) * 8;
        if (level == int'(size)) begin
          mem_write64(pte_pa, make_pte(44'(pa[39:12]), flags));
          return;
        end

        pte = mem_read64(pte_pa);
        if (!pte[0]) begin
          next_table = alloc_page();
          mem_write64(pte_pa, make_pte(44'(next_table[39:12]), PTE_V));
          table_addr = next_table;
        end else if (is_pointer(pte)) begin
          table_addr = {pte[37:10], 12'b0};
        end else begin
          $error("kt_ref_pkg: map_s2 of GPA 0x%0h meets a leaf at level %0d", gpa, level);
          return;
        end
      end
    endfunction

    static function automatic void map_s1(bit [28:0] s1root, bit s2en, bit [27:0] s2root,
                                          bit [40:0] va, bit [40:0] target, int unsigned size,
                                          bit [7:0] flags);
      bit [40:0] table_gaddr;
      bit [39:0] pte_pa;
      bit [39:0] next_pa;
      bit [40:0] next_gaddr;
      bit [63:0] pte;

      if ((target & ((41'd1 << (12 + 9 * size)) - 1)) != '0 ||
          (va & ((41'd1 << (12 + 9 * size)) - 1)) != '0)
        $error("kt_ref_pkg: map_s1 of VA 0x%0h to 0x%0h is not aligned to its size", va, target);

      table_gaddr = {s1root, 12'b0};
      for (int level = 2; level >= int'(size); level--) begin
        pte_pa = resolve_table(s2en, s2root, table_gaddr + 41'(va[12+9*level+:9]) * 8);
        if (level == int'(size)) begin
          mem_write64(pte_pa, make_pte(44'(target[40:12]), flags));
          return;
        end

        pte = mem_read64(pte_pa);
        if (!pte[0]) begin
          next_pa = alloc_page();
          next_gaddr = s2en ? 41'(next_pa) + TABLE_GPA_OFFSET : 41'(next_pa);
          if (s2en) map_s2(s2root, next_gaddr, next_pa, SIZE_4K, TABLE_S2_FLAGS);
          mem_write64(pte_pa, make_pte(44'(next_gaddr[40:12]), PTE_V));
          table_gaddr = next_gaddr;
        end else if (is_pointer(pte)) begin
          table_gaddr = {pte[38:10], 12'b0};
        end else begin
          $error("kt_ref_pkg: map_s1 of VA 0x%0h meets a leaf at level %0d", va, level);
          return;
        end
      end
    endfunction

    static function automatic bit [28:0] new_s1_root(bit s2en, bit [27:0] s2root);
      bit [39:0] pa;
      bit [40:0] gpa;
      pa = alloc_page();
      if (!s2en) return 29'(pa[39:12]);
      gpa = 41'(pa) + TABLE_GPA_OFFSET;
      map_s2(s2root, gpa, pa, SIZE_4K, TABLE_S2_FLAGS);
      return gpa[40:12];
    endfunction

    // Stage-1 PTE of a VA at one level, as its guest (or physical) address and as its PA
    static function automatic bit [40:0] pte_gaddr_s1(bit [28:0] s1root, bit s2en,
                                                      bit [27:0] s2root, bit [40:0] va, int level);
      bit [40:0] table_gaddr;
      bit [40:0] gaddr;
      bit [63:0] pte;

      table_gaddr = {s1root, 12'b0};
      for (int walk_level = 2; walk_level >= level; walk_level--) begin
        gaddr = table_gaddr + 41'(va[12+9*walk_level+:9]) * 8;
        if (walk_level == level) return gaddr;
        pte = mem_read64(resolve_table(s2en, s2root, gaddr));
        if (!is_pointer(pte)) begin
          $error("kt_ref_pkg: no stage-1 table at level %0d for VA 0x%0h", level, va);
          return '0;
        end
        table_gaddr = {pte[38:10], 12'b0};
      end
      return '0;
    endfunction

    static function automatic bit [39:0] pte_addr_s1(bit [28:0] s1root, bit s2en, bit [27:0] s2root,
                                                     bit [40:0] va, int level);
      return resolve_table(s2en, s2root, pte_gaddr_s1(s1root, s2en, s2root, va, level));
    endfunction

    static function automatic bit [39:0] pte_addr_s2(bit [27:0] s2root, bit [40:0] gpa, int level);
      bit [39:0] table_addr;
      bit [39:0] pte_pa;
      bit [63:0] pte;
      bit [10:0] index;

      table_addr = {s2root[27:2], 2'b00, 12'b0};
      for (int walk_level = 2; walk_level >= level; walk_level--) begin
        index  = walk_level == 2 ? gpa[40:30] : 11'(gpa[12+9*walk_level+:9]);
        pte_pa = table_addr + 40'(index) * 8;
        if (walk_level == level) return pte_pa;
        pte = mem_read64(pte_pa);
        if (!is_pointer(pte)) begin
          $error("kt_ref_pkg: no stage-2 table at level %0d for GPA 0x%0h", level, gpa);
          return '0;
        end
        table_addr = {pte[37:10], 12'b0};
      end
      return '0;
    endfunction

  endclass

  // Fault records

  typedef struct packed {
    bit [3:0] cause;
    bit [1:0] stage;
    bit implicit;
    bit world;
    bit write;
    bit instruction;
    bit privileged;
    bit [1:0] port;
    bit [7:0] stream;
    bit [40:0] addr;
    bit [40:0] gpa;
    bit [15:0] asid;
    bit [13:0] vmid;
  } fault_record_t;

  // A record expected for one request, with the context its walk runs in. ASID and VMID are
  // undefined for a STREAM or DESC_ACCESS fault, where no usable descriptor was read.
  typedef struct packed {
    fault_record_t record;
    bit ids_undefined;
    bit s1en;
    bit s2en;
    bit refused_early;
  } record_prediction_t;

  // A bare-mode address fault is the only fault of a request that writes no record
  function automatic bit record_expected(result_t result);
    return result.fault && !(result.cause == CAUSE_ADDRESS && result.stage == 0);
  endfunction

  function automatic record_prediction_t predict_record(int unsigned port, bit write,
                                                        bit [2:0] prot, bit [7:0] sid,
                                                        bit [40:0] addr, result_t result);
    record_prediction_t prediction;
    bit [63:0] word0;
    bit stream_fault;
    word0 = mem_read64(descriptor_addr(prot[1], sid));
    stream_fault = result.cause == CAUSE_STREAM || result.cause == CAUSE_DESC_ACCESS;

    prediction = '0;
    prediction.record.cause = 4'(result.cause);
    prediction.record.stage = 2'(result.stage);
    prediction.record.implicit = result.implicit;
    prediction.record.world = prot[1];
    prediction.record.write = write;
    prediction.record.instruction = write ? 1'b0 : prot[2];
    prediction.record.privileged = prot[0];
    prediction.record.port = 2'(port);
    prediction.record.stream = sid;
    prediction.record.addr = addr;
    prediction.record.gpa = result.stage == 2 ? result.gpa : '0;
    prediction.record.asid = word0[31:16];
    prediction.record.vmid = word0[45:32];
    prediction.s1en = word0[1];
    prediction.s2en = word0[2];
    prediction.ids_undefined = stream_fault;
    prediction.refused_early = (ctrl[prot[1]] & CTRL_ENABLE) == '0 ||
        {1'b0, sid} >= strtab_size[prot[1]];
    return prediction;
  endfunction

  function automatic fault_record_t decode_record(bit [63:0] w0, bit [63:0] w1, bit [63:0] w2,
                                                  bit [63:0] w3);
    fault_record_t record;
    record.cause = w0[3:0];
    record.stage = w0[5:4];
    record.implicit = w0[6];
    record.world = w0[7];
    record.write = w0[8];
    record.instruction = w0[9];
    record.privileged = w0[10];
    record.port = w0[13:12];
    record.stream = w0[23:16];
    record.addr = w1[40:0];
    record.gpa = w2[40:0];
    record.asid = w3[15:0];
    record.vmid = w3[29:16];
    return record;
  endfunction

  function automatic bit record_matches(record_prediction_t prediction, fault_record_t seen);
    fault_record_t expected;
    expected = prediction.record;
    if (prediction.ids_undefined) begin
      expected.asid = seen.asid;
      expected.vmid = seen.vmid;
    end
    return seen == expected;
  endfunction

  function automatic string describe_record(fault_record_t record);
    return $sformatf(
        "cause %0d stage %0d implicit %0d world %0d write %0d instr %0d priv %0d port %0d sid %0d address %h GPA %h ASID %h VMID %h",
        record.cause,
        record.stage,
        record.implicit,
        record.world,
        record.write,
        record.instruction,
        record.privileged,
        record.port,
        record.stream,
        record.addr,
        record.gpa,
        record.asid,
        record.vmid
    );
  endfunction

  // Two faults of walks may share one record when both miss on one page in one context and
  // fault alike. The record belongs to the first request attached to the walk, which the ports
  // do not show, so any of them may own it. STREAM and DESC_ACCESS faults have a record each.
  function automatic bit may_share_record(record_prediction_t a, record_prediction_t b);
    return a.record.cause != 4'(CAUSE_STREAM) && a.record.cause != 4'(CAUSE_DESC_ACCESS) &&
        a.record.world == b.record.world && a.record.cause == b.record.cause &&
        a.record.stage == b.record.stage && a.record.implicit == b.record.implicit &&
        a.record.addr[40:12] == b.record.addr[40:12] && a.s1en == b.s1en && a.s2en == b.s2en &&
        a.record.asid == b.record.asid && a.record.vmid == b.record.vmid;
  endfunction

  // Address of the record at one producer index. Base bits below the queue size read as zero.
  function automatic bit [39:0] fq_record_addr(bit world, bit [15:0] index);
    bit [39:0] base;
    bit [39:0] span;
    span = 40'd32 << fq_size[world];
    base = {fq_base[world], 5'b0} & ~(span - 40'd1);
    return base + 40'd32 * 40'(index & fq_index_mask(world));
  endfunction

  function automatic bit fq_full(bit world);
    return (((fq_prod[world] + 16'd1) ^ fq_cons[world]) & fq_index_mask(world)) == '0;
  endfunction

  // Model entry points

  function automatic void apb_read(bit world, bit [11:0] addr, output bit [31:0] data,
                                   output bit slverr);
    model::apb_read(world, addr, data, slverr);
  endfunction

  function automatic void apb_write(bit world, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                                    output bit slverr);
    model::apb_write(world, addr, data, strb, slverr);
  endfunction

  function automatic result_t translate(bit world, bit [7:0] sid, bit [40:0] addr, bit write,
                                        bit exec, bit priv);
    return model::translate(world, sid, addr, write, exec, priv);
  endfunction

  function automatic bit [28:0] new_s1_root(bit s2en, bit [27:0] s2root);
    return model::new_s1_root(s2en, s2root);
  endfunction

  function automatic void map_s2(bit [27:0] s2root, bit [40:0] gpa, bit [39:0] pa,
                                 int unsigned size, bit [7:0] flags);
    model::map_s2(s2root, gpa, pa, size, flags);
  endfunction

  function automatic void map_s1(bit [28:0] s1root, bit s2en, bit [27:0] s2root, bit [40:0] va,
                                 bit [40:0] target, int unsigned size, bit [7:0] flags);
    model::map_s1(s1root, s2en, s2root, va, target, size, flags);
  endfunction

  function automatic bit [40:0] pte_gaddr_s1(bit [28:0] s1root, bit s2en, bit [27:0] s2root,
                                             bit [40:0] va, int level);
    return model::pte_gaddr_s1(s1root, s2en, s2root, va, level);
  endfunction

  function automatic bit [39:0] pte_addr_s1(bit [28:0] s1root, bit s2en, bit [27:0] s2root,
                                            bit [40:0] va, int level);
    return model::pte_addr_s1(s1root, s2en, s2root, va, level);
  endfunction

  function automatic bit [39:0] pte_addr_s2(bit [27:0] s2root, bit [40:0] gpa, int level);
    return model::pte_addr_s2(s2root, gpa, level);
  endfunction
endpackage
