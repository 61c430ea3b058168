// Sixteen DLLP slots with a FIFO of slot numbers that keeps them oldest first.
// A DLLP for an empty slot fills it and joins the tail; one for a waiting slot overwrites it in
// place when the row allows replacement and is refused otherwise. The head slot's value is kept
// in its own registers, so the reader sees flops, and a take empties that slot in its cycle.
module ptm_dllp_slots
  import ptm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                 accept,
    input logic [   SLOT_W-1:0] accept_slot,
    input logic                 accept_replace,
    input logic [DLLP_BITS-1:0] accept_dllp,
    input logic                 accept_ofc,

    input  logic                 take,
    output logic                 head_avail,
    output logic [   SLOT_W-1:0] head_slot,
    output logic [DLLP_BITS-1:0] head_dllp,
    output logic                 head_ofc,

    output logic stored,
    output logic replaced,
    output logic refused
);

  localparam int COUNT_W = SLOT_W + 1;

  logic [    SLOTS-1:0] slot_valid;
  logic [DLLP_BITS-1:0] slot_dllp       [SLOTS];
  logic [    SLOTS-1:0] slot_ofc;

  // order[0] is the head; entries at and above order_count are unused
  logic [   SLOT_W-1:0] order           [SLOTS];
  logic [  COUNT_W-1:0] order_count;

  logic                 pop;
  logic                 slot_busy;
  logic                 write;
  logic [  COUNT_W-1:0] count_after_pop;
  logic [   SLOT_W-1:0] order_next      [SLOTS];
  logic [  COUNT_W-1:0] count_next;
  logic [   SLOT_W-1:0] second_slot;
  logic [DLLP_BITS-1:0] next_dllp;
  logic                 next_ofc;

  // accept against take
  // A take of the accepted slot in the same cycle sends the old value, so the slot counts as
  // empty for the accept and the new value goes to the tail.
  assign pop = take && head_avail;
  assign slot_busy = slot_valid[accept_slot] && !(pop && (head_slot == accept_slot));
  assign stored = accept && !slot_busy;
  assign replaced = accept && slot_busy && accept_replace;
  assign refused = accept && slot_busy && !accept_replace;
  assign write = stored || replaced;

  // slot storage
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_valid <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (write && (accept_slot == SLOT_W'(s))) slot_valid[s] <= 1'b1;
        else if (pop && (head_slot == SLOT_W'(s))) slot_valid[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      slot_dllp[accept_slot] <= accept_dllp;
      slot_ofc[accept_slot]  <= accept_ofc;
    end
  end

  // order queue
  assign count_after_pop = order_count - COUNT_W'(pop);
  assign count_next = count_after_pop + COUNT_W'(stored);

  always_comb begin
    for (int i = 0; i < SLOTS - 1; i++) order_next[i] = pop ? order[i+1] : order[i];
    order_next[SLOTS-1] = order[SLOTS-1];
    for (int i = 0; i < SLOTS; i++) begin
      if (stored && (count_after_pop == COUNT_W'(i))) order_next[i] = accept_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      order_count <= '0;
      for (int i = 0; i < SLOTS; i++) order[i] <= '0;
    end else begin
      order_count <= count_next;
      for (int i = 0; i < SLOTS; i++) order[i] <= order_next[i];
    end
  end

  // next head value
  // The value for the new head comes from storage or, when the accept writes that slot now,
  // from the accept itself.
  assign head_slot   = order[0];
  assign second_slot = order[1];

  always_comb begin
    if (write && (accept_slot == order_next[0])) begin
      next_dllp = accept_dllp;
      next_ofc  = accept_ofc;
    end else if (pop) begin
      next_dllp = slot_dllp[second_slot];
      next_ofc  = slot_ofc[second_slot];
    end else begin
      next_dllp = head_dllp;
      next_ofc  = head_ofc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_avail <= 1'b0;
      head_dllp  <= '0;
      head_ofc   <= 1'b0;
    end else begin
      head_avail <= (count_next != '0);
      head_dllp  <= (count_next != '0) ? next_dllp : '0;
      head_ofc   <= (count_next != '0) && next_ofc;
    end
  end

endmodule
