package knp_ref_ras_pkg;

  localparam int unsigned RAS_ENTRIES = 32;

  // what the stack gives for one committed return
  typedef enum int {
    RAS_RIGHT,
    RAS_WRONG,
    RAS_UNSURE,
    RAS_EMPTY
  } knp_ras_outcome_e;

  // The stack as the committed stream leaves it. Every wrong path is assumed to be
  // repaired in full, which the two-field checkpoint guarantees as long as no wrong
  // path pops twice and then pushes. A wrong path that pushes past a full stack
  // replaces the oldest entries, so the slots it can reach are marked unsure.
  class knp_ref_ras;
    logic [63:0] entry_addr[RAS_ENTRIES];
    logic entry_valid[RAS_ENTRIES];
    logic entry_unsure[RAS_ENTRIES];
    int unsigned tos;
    int unsigned live;
    longint unsigned pushes;
    longint unsigned overflows;

    function new();
      clear();
    endfunction

    function void clear();
      tos = 0;
      live = 0;
      pushes = 0;
      overflows = 0;
      for (int k = 0; k < RAS_ENTRIES; k++) begin
        entry_addr[k]   = '0;
        entry_valid[k]  = 1'b0;
        entry_unsure[k] = 1'b0;
      end
    endfunction

    // a push onto a full stack replaces the oldest entry
    function void push(logic [63:0] return_addr);
      tos = (tos + 1) % RAS_ENTRIES;
      if (live == RAS_ENTRIES) overflows++;
      else live++;
      entry_addr[tos]   = return_addr;
      entry_valid[tos]  = 1'b1;
      entry_unsure[tos] = 1'b0;
      pushes++;
    endfunction

    // a wrong path from here may push this many entries before its redirect
    function void wrong_path(int unsigned reach);
      for (int unsigned k = 1; k <= reach && k < RAS_ENTRIES; k++)
      entry_unsure[(tos+k)%RAS_ENTRIES] = 1'b1;
    endfunction

    // only the checkpoint's top slot and a slot the redirecting call pushed survive a repair
    function void repair_top_only(int unsigned checkpoint_tos, logic pushed);
      for (int unsigned k = 0; k < RAS_ENTRIES; k++) begin
        if (k == checkpoint_tos || (pushed && k == tos)) continue;
        entry_unsure[k] = 1'b1;
      end
    endfunction

    // an empty slot still moves the index, as the hardware does
    function knp_ras_outcome_e pop(logic [63:0] target, output logic [63:0] predicted);
      knp_ras_outcome_e outcome;
      predicted = entry_addr[tos];
      if (!entry_valid[tos]) outcome = RAS_EMPTY;
      else if (entry_unsure[tos]) outcome = RAS_UNSURE;
      else if (entry_addr[tos] == target) outcome = RAS_RIGHT;
      else outcome = RAS_WRONG;
      tos = (tos + RAS_ENTRIES - 1) % RAS_ENTRIES;
      if (live != 0) live--;
      return outcome;
    endfunction
  endclass

endpackage
