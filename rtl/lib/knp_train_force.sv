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

  // Count refused cycles, then force the next cycle without a back-end redirect. The redirect
  // target must be looked up in the redirect cycle, so the forced access gives way to every
  // redirect and waits as long as redirects arrive in consecutive cycles.
  assign force_due = i_req && (wait_r == WAIT_W'(FORCE_WAIT));
  assign o_force   = force_due && !i_redirect;
  assign wait_nxt  = (i_req && !i_grant) ? (force_due ? wait_r : wait_r + 1'b1) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wait_r <= '0;
    end else begin
      wait_r <= wait_nxt;
    end
  end

  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r) <= FORCE_WAIT);

  a_force_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_force |-> !i_redirect);

  a_force_first_free_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (force_due && !i_redirect) |-> o_force);

  a_force_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_force |=> !o_force);

endmodule
