// Flit ingress of one stack.
// We take the stack's beats into a buffer of four beats while the stack sees Active and offer
// the head to the flit transmit unit, which pops beat 0 when the flit starts and beat 1 when it
// loads it. A flush drops every flit that has not started, but a beat 1 whose beat 0 has
// already been popped stays at the head so that the started flit can complete.
module ptm_arb_ingress
  import ptm_arb_pkg::*;
#(
    parameter int STACK  = 0,
    parameter int BEAT_W = ptm_pkg::BEAT_W
) (
    input logic clk,
    input logic rst_n,

    ptm_arb_cfg_if.unit          cfg,
    ptm_arb_event_if.ingress_src ev,
    ptm_arb_flit_if.src          out,

    input  logic              lp_valid,
    input  logic [BEAT_W-1:0] lp_data,
    output logic              pl_trdy
);

  import ptm_pkg::*;

  localparam int DEPTH = 4;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int LEVEL_W = PTR_W + 1;

  logic                              sees_active;
  logic                              flush;
  logic                              accept;
  logic                              pop;
  logic                              head_valid;

  logic                [  PTR_W-1:0] read_ptr;
  logic                [  PTR_W-1:0] write_ptr;
  logic                [LEVEL_W-1:0] level;
  logic                              head_beat;
  logic                              next_beat;
  logic                              room_q;

  logic                              keep;
  logic                [LEVEL_W-1:0] remaining;
  logic                              remaining_head_beat;
  logic                [LEVEL_W-1:0] level_next;
  logic                [  PTR_W-1:0] read_ptr_next;
  logic                [  PTR_W-1:0] write_ptr_next;

  logic                [ BEAT_W-1:0] entry               [DEPTH];
  ptm_arb_ingress_ev_t               ev_q;

  localparam int FLUSH_W = $bits(ev_q.flush_flits);

  logic [FLUSH_W-1:0] flits_left;

  assign sees_active = cfg.active[STACK] && (cfg.link_state == LINK_ACTIVE);
  assign flush = cfg.flush[STACK];
  assign pop = out.pop;
  assign head_valid = (level != '0);

  // We gate trdy with rst_n itself, because the control flops only clear at the first edge in
  // reset and no beat may be taken in that cycle.
  assign pl_trdy = room_q && sees_active && rst_n;
  assign accept = lp_valid && pl_trdy;

  // buffer pointers
  // Beats alternate from the head, so after a pop the head is the other beat. A flush keeps
  // the head only when it is a beat 1 whose beat 0 has gone, or the beat 1 behind a beat 0
  // popped at the same edge, which is either held already or written by this edge's accept.
  assign keep = head_valid && (head_beat != pop);
  assign remaining = level + LEVEL_W'(accept) - LEVEL_W'(pop);
  assign remaining_head_beat = head_beat ^ pop;
  assign read_ptr_next = read_ptr + PTR_W'(pop);

  always_comb begin
    if (flush) begin
      level_next = LEVEL_W'(keep);
      write_ptr_next = read_ptr_next + PTR_W'(keep);
    end else begin
      level_next = remaining;
      write_ptr_next = write_ptr + PTR_W'(accept);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      level     <= '0;
      head_beat <= 1'b0;
      next_beat <= 1'b0;
      room_q    <= 1'b1;
    end else begin
      read_ptr  <= read_ptr_next;
      write_ptr <= write_ptr_next;
      level     <= level_next;
      head_beat <= flush ? keep : remaining_head_beat;
      next_beat <= flush ? 1'b0 : next_beat ^ accept;
      room_q    <= (level_next != LEVEL_W'(DEPTH));
    end
  end

  // beat storage
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (accept && (int'(write_ptr) == i)) entry[i] <= lp_data;
    end
  end

  // head to flit transmit
  // A flit is ready only while the stack is Active, so nothing of it starts after the edge at
  // which the stack leaves Active, whenever the flush comes.
  assign out.head_valid = head_valid;
  assign out.head_beat = head_beat;
  assign out.data = entry[read_ptr];
  assign out.flit_ready = cfg.active[STACK] && head_valid && !head_beat
      && (level > LEVEL_W'(1) || accept);

  // events
  // The beats left after this edge alternate from remaining_head_beat, so counting their beats 0
  // gives the flits dropped, a partial one included and a kept beat 1 excluded.
  assign flits_left = FLUSH_W'((remaining + LEVEL_W'(!remaining_head_beat)) >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q <= '0;
    end else begin
      ev_q.flit_in <= accept && next_beat;
      ev_q.stack_bits <= accept && !next_beat && (lp_data[STACK_BIT] || lp_data[MSG_BIT]);
      ev_q.flush_flits <= flush ? flits_left : '0;
    end
  end

  assign ev.ingress[STACK] = ev_q;

endmodule
