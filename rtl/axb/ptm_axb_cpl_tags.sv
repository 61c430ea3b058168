// Outbound read tags: free list, tag states, completion timeout and quarantine.
// The free list is an age matrix, so any number of tags can return in one cycle and the head
// is still the tag that has been free longest (tags returning together go in tag order).
// A sent tag times out at the second tick after its MRd left and is quarantined until the
// next tick, until the period is written to 0, or until link down.
module ptm_axb_cpl_tags
  import ptm_axb_pkg::CPL_TIMEOUT_W;
#(
    parameter int TAGS   = ptm_axb_pkg::TAGS,
    parameter int TAG_W  = $clog2(TAGS),
    parameter int SLOT_W = 5
) (
    input logic clk,
    input logic rst_n,

    input logic [CPL_TIMEOUT_W-1:0] cpl_timeout,
    input logic                     cpl_timeout_write,
    input logic                     link_drop,

    // head of the free list, taken by an MRd registration
    output logic              head_valid,
    output logic [ TAG_W-1:0] head_tag,
    input  logic              take,
    input  logic [SLOT_W-1:0] take_slot,

    input logic             np_sent,
    input logic [TAG_W-1:0] np_sent_tag,

    // final or error completion
    input logic             retire,
    input logic [TAG_W-1:0] retire_tag,

    output logic [  TAGS-1:0] outstanding,
    output logic [  TAGS-1:0] quarantined,
    output logic [  TAGS-1:0] expire,
    output logic [SLOT_W-1:0] tag_slot   [TAGS]
);

  typedef enum logic [1:0] {
    TAG_FREE,
    TAG_OUTSTANDING,
    TAG_QUARANTINED
  } tag_state_e;

  tag_state_e                     state       [TAGS];
  logic       [         TAGS-1:0] sent;
  logic       [         TAGS-1:0] ticked;
  logic       [         TAGS-1:0] free;
  logic       [         TAGS-1:0] freed;
  logic       [         TAGS-1:0] head_onehot;

  // tick
  logic       [CPL_TIMEOUT_W-1:0] tick_count;
  logic                           timer_on;
  logic                           tick;

  assign timer_on = (cpl_timeout != '0);
  assign tick = timer_on && !cpl_timeout_write && (tick_count >= cpl_timeout - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || cpl_timeout_write || tick || !timer_on) begin
      tick_count <= '0;
    end else begin
      tick_count <= tick_count + 1'b1;
    end
  end

  // tag states
  for (genvar t = 0; t < TAGS; t++) begin : g_tag
    logic taken;
    logic retired;
    logic sent_now;
    logic released;

    assign taken = take && (head_tag == TAG_W'(t));
    assign retired = retire && (retire_tag == TAG_W'(t));
    assign sent_now = np_sent && (np_sent_tag == TAG_W'(t)) && (state[t] == TAG_OUTSTANDING);
    assign expire[t] = tick && (state[t] == TAG_OUTSTANDING) && sent[t] && ticked[t];
    assign released = (state[t] == TAG_QUARANTINED) && (tick || !timer_on);

    assign outstanding[t] = (state[t] == TAG_OUTSTANDING);
    assign quarantined[t] = (state[t] == TAG_QUARANTINED);
    assign free[t] = (state[t] == TAG_FREE);
    assign freed[t] = !free[t]
        && (link_drop || (outstanding[t] && retired && !expire[t]) || released);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[t]  <= TAG_FREE;
        sent[t]   <= 1'b0;
        ticked[t] <= 1'b0;
      end else if (freed[t]) begin
        state[t] <= TAG_FREE;
      end else if (taken) begin
        state[t]  <= TAG_OUTSTANDING;
        sent[t]   <= 1'b0;
        ticked[t] <= 1'b0;
      end else if (expire[t]) begin
        state[t] <= TAG_QUARANTINED;
      end else if (sent_now) begin
        sent[t]   <= 1'b1;
        ticked[t] <= 1'b0;
      end else if (tick && sent[t]) begin
        ticked[t] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (taken) tag_slot[t] <= take_slot;
    end
  end

  // age matrix
  // One bit per pair i < j, set when tag i has been free longer than tag j. Tags freed at one
  // edge become younger than every other tag and keep tag order among themselves.
  localparam int PAIRS = TAGS * (TAGS - 1) / 2;

  function automatic int pair(input int i, input int j);
    return i * (2 * TAGS - i - 1) / 2 + j - i - 1;
  endfunction

  logic [PAIRS-1:0] aged;
  logic [ TAGS-1:0] older[TAGS];

  always_ff @(posedge clk) begin
    for (int i = 0; i < TAGS; i++) begin
      for (int j = i + 1; j < TAGS; j++) begin
        if (!rst_n) aged[pair(i, j)] <= 1'b1;
        else if (freed[j]) aged[pair(i, j)] <= 1'b1;
        else if (freed[i]) aged[pair(i, j)] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < TAGS; i++) begin
      for (int j = 0; j < TAGS; j++) begin
        if (i < j) older[i][j] = aged[pair(i, j)];
        else if (i > j) older[i][j] = !aged[pair(j, i)];
        else older[i][j] = 1'b1;
      end
    end
  end

  for (genvar i = 0; i < TAGS; i++) begin : g_head
    assign head_onehot[i] = free[i] && ((~free | older[i]) == '1);
  end

  always_comb begin
    head_tag = '0;
    for (int t = 0; t < TAGS; t++) begin
      if (head_onehot[t]) head_tag = head_tag | TAG_W'(t);
    end
  end

  assign head_valid = (free != '0);

endmodule
