// Enables of the L2 way macros, per macro and per bank
package tb_sram_pkg;

  longint unsigned macro_enables = 0;
  longint unsigned bank_enables = 0;
  longint unsigned bank_write_enables = 0;
  longint unsigned last_enable[string];
  longint unsigned last_write[string];
  int unsigned macros_in_bank[string];

  // A macro sits at <L2>.g_bank[b].u_bank.g_way[w].u_ram.g_macro.u_macro, so its bank is the
  // path up to the g_bank scope. A path without one is a bank of its own, and the test's check
  // of two banks of four macros then fails.
  function automatic string bank_of(string counter_path);
    for (int i = 0; i + 7 <= counter_path.len(); i++) begin
      if (counter_path.substr(i, i + 6) == "g_bank[") begin
        for (int j = i + 7; j < counter_path.len(); j++) begin
          if (counter_path[j] == "]") return counter_path.substr(0, j);
        end
      end
    end
    return counter_path;
  endfunction

  // The macros of a bank share a clock, so the time of an enable names its cycle. A cycle in
  // which any macro of a bank writes also counts as a write of that bank.
  function automatic void enable(string bank, longint unsigned now, bit write);
    macro_enables++;
    if (!last_enable.exists(bank) || last_enable[bank] != now) begin
      last_enable[bank] = now;
      bank_enables++;
    end
    if (write && (!last_write.exists(bank) || last_write[bank] != now)) begin
      last_write[bank] = now;
      bank_write_enables++;
    end
  endfunction

endpackage
