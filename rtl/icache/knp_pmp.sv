module knp_pmp
  import knp_pkg::*;
#(
    parameter  int unsigned LINES  = 2,
    localparam int unsigned LINE_W = PA_W - $clog2(LINE_BYTES)
) (
    input logic i_clk,

    input logic [PMP_ENTRIES-1:0][          7:0] i_pmpcfg,
    input logic [PMP_ENTRIES-1:0][PMPADDR_W-1:0] i_pmpaddr,

    input  logic [      1:0]             i_priv,
    input  logic [LINES-1:0][LINE_W-1:0] i_line,
    output logic [LINES-1:0]             o_allow
);

  localparam int unsigned GRAIN_SHIFT = $clog2(LINE_BYTES) - 2;
  localparam int unsigned CMP_W = PMPADDR_W - GRAIN_SHIFT;

  localparam logic [1:0] A_TOR = 2'd1;
  localparam logic [1:0] A_NAPOT = 2'd3;

  typedef struct packed {
    logic             tor;
    logic             napot;
    logic             x;
    logic             lock;
    logic [CMP_W-1:0] base;
    logic [CMP_W-1:0] care;
  } region_t;

  region_t [PMP_ENTRIES-1:0] region_nxt;
  region_t [PMP_ENTRIES-1:0] region_r;

  // decode, one line per unit of comparison
  always_comb begin
    for (int i = 0; i < PMP_ENTRIES; i++) begin
      logic [PMPADDR_W-1:0] addr;
      logic below_ones;
      addr = i_pmpaddr[i];

      // the granule forces the low napot bits to ones
      addr[GRAIN_SHIFT-2:0] = '1;
      region_nxt[i].tor = (i_pmpcfg[i][4:3] == A_TOR);
      region_nxt[i].napot = (i_pmpcfg[i][4:3] == A_NAPOT);
      region_nxt[i].x = i_pmpcfg[i][2];
      region_nxt[i].lock = i_pmpcfg[i][7];
      region_nxt[i].base = addr[PMPADDR_W-1:GRAIN_SHIFT];

      // a napot bit is ignored when every bit below it is one
      below_ones = &addr[GRAIN_SHIFT-1:0];
      for (int b = 0; b < int'(CMP_W); b++) begin
        region_nxt[i].care[b] = !below_ones;
        below_ones = below_ones && addr[GRAIN_SHIFT+b];
      end
    end
  end

  // The decoded regions lag the csr input by one cycle. The csr state only
  // changes with a redirect, and the first lookup after it reaches the check
  // two cycles later.
  always_ff @(posedge i_clk) begin
    region_r <= region_nxt;
  end

  // first matching entry decides
  always_comb begin
    for (int l = 0; l < int'(LINES); l++) begin
      logic [CMP_W-1:0] line;
      logic [PMP_ENTRIES-1:0] at_or_above;
      logic [PMP_ENTRIES-1:0] match;
      logic found;
      logic allow;
      line = CMP_W'(i_line[l]);

      for (int i = 0; i < PMP_ENTRIES; i++) begin
        at_or_above[i] = (line >= region_r[i].base);
      end

      for (int i = 0; i < PMP_ENTRIES; i++) begin
        logic tor_hit;
        logic napot_hit;
        tor_hit   = ((i == 0) || at_or_above[(i+PMP_ENTRIES-1)%PMP_ENTRIES]) && !at_or_above[i];
        napot_hit = (((line ^ region_r[i].base) & region_r[i].care) == '0);
        match[i]  = (region_r[i].tor && tor_hit) || (region_r[i].napot && napot_hit);
      end

      found = 1'b0;
      allow = (i_priv == PRIV_M);
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        if (match[i] && !found) begin
          found = 1'b1;
          allow = region_r[i].x || ((i_priv == PRIV_M) && !region_r[i].lock);
        end
      end
      o_allow[l] = allow;
    end
  end

  // without locked entries m-mode fetches everywhere
  logic any_lock;
  always_comb begin
    any_lock = 1'b0;
    for (int i = 0; i < PMP_ENTRIES; i++) any_lock |= region_r[i].lock;
  end

  a_machine_open :
  assert property (@(posedge i_clk) ((i_priv == PRIV_M) && !any_lock) |-> (&o_allow));

  a_widths :
  assert property (@(posedge i_clk) (GRAIN_SHIFT >= 2) && (LINE_W <= CMP_W));

endmodule
