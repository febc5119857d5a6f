package knp_ref_ras_pkg;

  localparam int unsigned RAS_ENTRIES = 32;

  // what the stack gives for one committed return
  typedef enum int {
    RAS_RIGHT,
    RAS_WRONG,
    RAS_EMPTY
  } knp_ras_outcome_e;

  // The stack as the committed stream leaves it. Every wrong path is assumed to be
  // repaired in full, which the two-field checkpoint guarantees as long as no wrong
  // path pops twice and then pushes.
  class knp_ref_ras;
    logic [63:0] entry_addr[RAS_ENTRIES];
    logic entry_valid[RAS_ENTRIES];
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
        entry_addr[k]  = '0;
        entry_valid[k] = 1'b0;
      end
    endfunction

    // a push onto a full stack replaces the oldest entry
    function void push(logic [63:0] return_addr);
      tos = (tos + 1) % RAS_ENTRIES;
      if (live == RAS_ENTRIES) overflows++;
      else live++;
      entry_addr[tos]  = return_addr;
      entry_valid[tos] = 1'b1;
      pushes++;
    endfunction

    // an empty slot still moves the index, as the hardware does
    function knp_ras_outcome_e pop(logic [63:0] target, output logic [63:0] predicted);
      knp_ras_outcome_e outcome;
      predicted = entry_addr[tos];
      if (!entry_valid[tos]) outcome = RAS_EMPTY;
      else if (entry_addr[tos] == target) outcome = RAS_RIGHT;
      else outcome = RAS_WRONG;
      tos = (tos + RAS_ENTRIES - 1) % RAS_ENTRIES;
      if (live != 0) live--;
      return outcome;
    endfunction
  endclass

endpackage
