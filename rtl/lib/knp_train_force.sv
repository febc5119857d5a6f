module knp_train_force #(
    parameter  int unsigned FORCE_WAIT = 8,
    localparam int unsigned WAIT_W     = $clog2(FORCE_WAIT + 1)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_clear,
    input  logic i_req,
    input  logic i_grant,
    input  logic i_redirect,
    output logic o_force
);

  logic [WAIT_W-1:0] wait_r;
  logic [WAIT_W-1:0] wait_nxt;
  logic              force_due;
  logic              yield_r;

  // count refused cycles, then force one. A forced cycle gives way once to a back-end redirect,
  // because the redirect target must be looked up in the redirect cycle.
  assign force_due = i_req && (wait_r == WAIT_W'(FORCE_WAIT));
  assign o_force   = force_due && (!i_redirect || yield_r);
  assign wait_nxt  = (i_req && !i_grant) ? (force_due ? wait_r : wait_r + 1'b1) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wait_r  <= '0;
      yield_r <= 1'b0;
    end else begin
      wait_r  <= wait_nxt;
      yield_r <= force_due && !o_force && !i_grant;
    end
  end

  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r) <= FORCE_WAIT);

  a_yield_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (yield_r && force_due) |-> o_force);

  a_force_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_force |=> !o_force);

endmodule
