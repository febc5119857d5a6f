package ind_model_pkg;

  localparam int ENTRIES = 1024;
  localparam int RAS_ENTRIES = 32;
  localparam int SWEEP_CYCLES = 256;
  localparam int TRAIN_BOUND = 20;

  typedef bit [47:0] addr_t;

  typedef struct {
    bit    valid;
    bit [8:0] tag;
    addr_t target;
  } entry_m;

  typedef struct {
    bit    valid;
    addr_t addr;
  } slot_m;

  // index and tag as tabulated in the manual, one output bit at a time
  function automatic bit [9:0] index_of(addr_t pc, bit [15:0] h);
    bit [9:0] idx;
    for (int b = 0; b < 10; b++) begin
      idx[b] = pc[1+b] ^ pc[11+b] ^ h[b] ^ ((b >= 4) ? h[10+b-4] : 1'b0);
    end
    return idx;
  endfunction

  function automatic bit [8:0] tag_of(addr_t pc, bit [15:0] h);
    bit [8:0] tag;
    bit [8:0] rotated;
    rotated = {h[6:0], h[15:14]};
    for (int b = 0; b < 9; b++) begin
      tag[b] = pc[21+b] ^ pc[30+b] ^ rotated[b] ^ ((b < 7) ? h[7+b] : 1'b0);
    end
    return tag;
  endfunction

  class ind_model;

    // indirect table and its clear sweep
    entry_m table_m     [    ENTRIES];
    int     sweep_left;

    // training in work: the entry before the request, which a lookup may still see
    bit     pending;
    int     pending_idx;
    entry_m pending_old;
    int     pending_age;

    // return address stack, with the cycle each slot was last written
    slot_m  stack       [RAS_ENTRIES];
    int     tos;
    longint written_at  [RAS_ENTRIES];

    function new();
      reset();
    endfunction

    function void reset();
      clear();
      tos = 0;
      foreach (stack[i]) begin
        stack[i].valid = 0;
        stack[i].addr  = '0;
        written_at[i]  = -1;
      end
    endfunction

    function void clear();
      foreach (table_m[i]) table_m[i] = '{valid: 0, tag: '0, target: '0};
      sweep_left = SWEEP_CYCLES;
      pending = 0;
      pending_age = 0;
    endfunction

    function bit ready();
      return sweep_left == 0;
    endfunction

    // end of a cycle without reset or clear
    function void step();
      if (sweep_left > 0) sweep_left--;
      if (pending) pending_age++;
    endfunction

    // lookup against the table as it stands; ambiguous when a request in work
    // may or may not have written the entry yet
    function void lookup(input addr_t pc, input bit [15:0] h, input bit en, output bit hit,
                         output addr_t target, output bit ambiguous, output bit alt_hit,
                         output addr_t alt_target);
      int           idx;
      bit     [8:0] tag;
      entry_m       e;
      idx = int'(index_of(pc, h));
      tag = tag_of(pc, h);
      e = table_m[idx];
      hit = en && ready() && e.valid && (e.tag == tag);
      target = e.target;
      ambiguous = pending && (pending_idx == idx) && en && ready();
      alt_hit = 0;
      alt_target = '0;
      if (ambiguous) begin
        alt_hit = pending_old.valid && (pending_old.tag == tag);
        alt_target = pending_old.target;
      end
    endfunction

    // an accepted request; returns whether it needs the ram
    function bit train(bit meta_hit, bit [9:0] idx, bit [8:0] tag, bit mispredict, bit target_ok,
                       addr_t target);
      if (meta_hit && !mispredict) return 0;
      pending = 1;
      pending_idx = int'(idx);
      pending_old = table_m[idx];
      pending_age = 0;
      if (target_ok) table_m[idx] = '{valid: 1, tag: tag, target: target};
      else table_m[idx] = '{valid: 0, tag: '0, target: '0};
      return 1;
    endfunction

    function void train_done();
      pending = 0;
    endfunction

    // return address stack operations of one cycle
    function void ras_op(bit push, bit pop, addr_t addr, longint cycle);
      if (push) begin
        tos = (tos + 1) % RAS_ENTRIES;
        stack[tos] = '{valid: 1, addr: addr};
        written_at[tos] = cycle;
      end else if (pop) begin
        tos = (tos + RAS_ENTRIES - 1) % RAS_ENTRIES;
      end
    endfunction

    function void ras_restore(int c_tos, bit c_valid, addr_t c_top, bit push, bit pop, addr_t addr,
                              longint cycle);
      tos = c_tos;
      stack[tos] = '{valid: c_valid, addr: c_top};
      written_at[tos] = cycle;
      ras_op(push, pop, addr, cycle);
    endfunction

    function int below(int t);
      return (t + RAS_ENTRIES - 1) % RAS_ENTRIES;
    endfunction

  endclass

endpackage
