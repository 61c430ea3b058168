// Cover points of the DLLP store unit bench
module ptm_dllp_tx_cover
  import ptm_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input int                      same_cycle_meets,
    input ptm_link_e               link_state,
    input logic                    dllp_valid,
    input logic      [ DLLP_W-1:0] dllp_data,
    input logic      [TIMER_W-1:0] refresh,
    input logic                    pick,
    input logic                    avail,
    input logic      [       31:0] head,
    input logic                    nio_req
);

  localparam int BEATS = DLLP_BITS / DLLP_W;

  // Every input is driven with nonblocking assignments or comes from the unit's registers, so
  // at a rising edge this block sees the cycle that the edge samples.
  int meets_previous;
  logic meet_seen;
  longint edge_count;
  int beat;
  logic [31:0] value;
  logic [31:0] last_value;
  longint last_edge;
  // the DLLP whose last beat came while the store was empty, until a pick
  bit lone;
  longint lone_edge;
  logic nio_previous;
  logic commit_previous;
  logic [TIMER_W-1:0] refresh_previous;
  int off_wait;
  logic eligible_seen;
  logic rise_seen;
  logic zero_fall_seen;
  logic off_wait_seen;

  initial begin
    meet_seen = 1'b0;
    edge_count = 0;
    beat = 0;
    lone = 1'b0;
    nio_previous = 1'b0;
    commit_previous = 1'b0;
    off_wait = 0;
    eligible_seen = 1'b0;
    rise_seen = 1'b0;
    zero_fall_seen = 1'b0;
    off_wait_seen = 1'b0;
  end

  always @(posedge clk) begin
    bit up;
    bit commit;
    up = rst_n && link_state != LINK_RESET;
    commit = up && pick && avail;

    meet_seen <= same_cycle_meets != meets_previous;
    meets_previous <= same_cycle_meets;

    // a pick at L + 2 takes the DLLP whose last beat came at L
    eligible_seen <= commit && edge_count == last_edge + 2 && head == last_value;

    // rise at F + n + 1, seen one edge later
    rise_seen <= up && nio_req && !nio_previous && lone && refresh_previous != 0 &&
        edge_count - 1 == lone_edge + longint'(refresh_previous) + 1;

    // a fall at an edge with REFRESH 0 and no pick
    zero_fall_seen <= up && !nio_req && nio_previous && !commit_previous && refresh_previous == 0;

    // a DLLP waiting at the head with the timer off, past the reset period
    off_wait = up && avail && !commit && refresh == 0 && !nio_req ? off_wait + 1 : 0;
    off_wait_seen <= off_wait > int'(REFRESH_RESET) + 1;

    if (commit) lone = 1'b0;
    if (!up) begin
      beat = 0;
      lone = 1'b0;
    end else if (dllp_valid) begin
      value[beat*DLLP_W+:DLLP_W] = dllp_data;
      beat++;
      if (beat == BEATS) begin
        beat = 0;
        if (!avail && !lone) begin
          lone = 1'b1;
          lone_edge = edge_count;
        end
        last_value = value;
        last_edge  = edge_count;
      end
    end
    nio_previous = nio_req;
    commit_previous = commit;
    refresh_previous = refresh;
    edge_count++;
  end

  accept_meets_pick :
  cover property (@(posedge clk) meet_seen);
  pick_at_first_eligible_edge :
  cover property (@(posedge clk) eligible_seen);
  nio_rise_exact :
  cover property (@(posedge clk) rise_seen);
  nio_fall_at_refresh_zero :
  cover property (@(posedge clk) zero_fall_seen);
  refresh_off_long_wait :
  cover property (@(posedge clk) off_wait_seen);

endmodule

bind ptm_dllp_tx_tb ptm_dllp_tx_cover #(
    .DLLP_W(DLLP_W)
) u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .same_cycle_meets(same_cycle_meets),
    .link_state      (link_state),
    .dllp_valid      (dllp_valid),
    .dllp_data       (dllp_data),
    .refresh         (refresh_period),
    .pick            (pick.pick),
    .avail           (pick.avail),
    .head            (pick.dllp),
    .nio_req         (nio_req)
);
