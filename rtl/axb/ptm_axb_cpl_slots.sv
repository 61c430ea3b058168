// Outbound read requests in registration order, which is also buffer line order. Each slot
// keeps its request's progress in lines: accepted by completions, released through the
// ordering gate, and from where an error response covers the rest. R walks the slots from the
// head, and a slot is popped once R has left its last line.
module ptm_axb_cpl_slots
  import ptm_axb_pkg::*;
#(
    parameter int SLOTS   = 32,
    parameter int SLOT_W  = $clog2(SLOTS),
    parameter int PART_W  = 5,
    parameter int COUNT_W = CPL_LINE_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic             link_drop,
    input logic [SEQ_W-1:0] posted_done,
    input logic [ TAGS-1:0] expire,

    // new request, or orphan lines that never get one
    output logic                    full,
    output logic [      SLOT_W-1:0] tail_slot,
    input  logic                    push,
    input  logic                    push_orphan,
    input  logic [       TAG_W-1:0] push_tag,
    input  logic [  CPL_LINE_W-1:0] push_line,
    input  logic [             6:0] push_addr,
    input  logic [BYTE_COUNT_W-1:0] push_remaining,
    input  logic [     COUNT_W-1:0] push_lines,

    // request lookup for a completion
    input  logic [      SLOT_W-1:0] look_slot,
    output logic [     COUNT_W-1:0] look_lines,
    output logic [      PART_W-1:0] look_accepted,
    output logic [  CPL_LINE_W-1:0] look_next_line,
    output logic [             6:0] look_next_addr,
    output logic [BYTE_COUNT_W-1:0] look_remaining,

    // good completion accepted
    input logic                    fill,
    input logic [      SLOT_W-1:0] fill_slot,
    input logic [      PART_W-1:0] fill_end,
    input logic                    fill_final,
    input logic                    fill_ro,
    input logic [       SEQ_W-1:0] fill_seq,
    input logic [  CPL_LINE_W-1:0] fill_next_line,
    input logic [             6:0] fill_next_addr,
    input logic [BYTE_COUNT_W-1:0] fill_remaining,

    // completion with an error status
    input logic              fail,
    input logic [SLOT_W-1:0] fail_slot,
    input logic [       1:0] fail_resp,

    // head, for R
    output logic               head_valid,
    output logic [COUNT_W-1:0] head_lines,
    output logic [ PART_W-1:0] head_released,
    output logic [ PART_W-1:0] head_accepted,
    output logic               head_err_valid,
    output logic [        1:0] head_err_resp,
    output logic               head_killed,
    input  logic               pop,

    output logic [SLOTS-1:0] live
);

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [COUNT_W-1:0]      lines;
    logic [PART_W-1:0]       accepted;
    logic [PART_W-1:0]       released;
    logic [SEQ_W-1:0]        wait_seq;
    logic [CPL_LINE_W-1:0]   next_line;
    logic [6:0]              next_addr;
    logic [BYTE_COUNT_W-1:0] remaining;
    logic                    err_valid;
    logic [1:0]              err_resp;
    logic                    killed;
  } slot_t;

  slot_t            slot     [SLOTS];

  // queue pointers
  logic  [SLOT_W:0] head_ptr;
  logic  [SLOT_W:0] tail_ptr;
  logic             pushing;

  assign pushing = push || push_orphan;
  assign full = (head_ptr[SLOT_W] != tail_ptr[SLOT_W])
      && (head_ptr[SLOT_W-1:0] == tail_ptr[SLOT_W-1:0]);
  assign head_valid = (head_ptr != tail_ptr);
  assign tail_slot = tail_ptr[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr <= '0;
      tail_ptr <= '0;
    end else begin
      if (pushing) tail_ptr <= tail_ptr + 1'b1;
      if (pop) head_ptr <= head_ptr + 1'b1;
    end
  end

  // a has reached b within half the sequence space
  function automatic logic reached(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[SEQ_W-1];
  endfunction

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic pushed_here;
    logic filled;
    logic failed;
    logic expired;
    logic held;
    logic open;
    logic new_open;

    assign pushed_here = pushing && (tail_ptr[SLOT_W-1:0] == SLOT_W'(s));
    assign filled = fill && (fill_slot == SLOT_W'(s));
    assign failed = fail && (fail_slot == SLOT_W'(s));
    assign expired = live[s] && expire[slot[s].tag];
    assign held = (slot[s].released != slot[s].accepted);
    assign open = held && reached(posted_done, slot[s].wait_seq);
    assign new_open = fill_ro || reached(posted_done, fill_seq);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        live[s] <= 1'b0;
      end else if (pushed_here) begin
        live[s] <= push;
      end else if (link_drop || failed || expired || (filled && fill_final)) begin
        live[s] <= 1'b0;
      end
    end

    // Held lines wait for wait_seq. A new completion joins them and moves wait_seq on, except
    // an RO one, which waits with the older lines rather than pass them. Every slot compares in
    // every cycle and releases its lines at once, so posted_done can never run half the
    // sequence space past lines still held and make the compare read "not reached" again.
    always_ff @(posedge clk) begin
      if (pushed_here) begin
        slot[s].tag <= push_tag;
        slot[s].lines <= push_lines;
        slot[s].accepted <= '0;
        slot[s].released <= '0;
        slot[s].wait_seq <= '0;
        slot[s].next_line <= push_line;
        slot[s].next_addr <= push_addr;
        slot[s].remaining <= push_remaining;
        slot[s].err_valid <= push_orphan;
        slot[s].err_resp <= AXI_SLVERR;
        slot[s].killed <= 1'b0;
      end else if (link_drop) begin
        // a request still waiting for completions answers SLVERR from the line R is on
        if (live[s]) slot[s].killed <= 1'b1;
      end else begin
        if (filled) begin
          slot[s].accepted  <= fill_end;
          slot[s].next_line <= fill_next_line;
          slot[s].next_addr <= fill_next_addr;
          slot[s].remaining <= fill_remaining;
          if ((!held || open) && new_open) begin
            slot[s].released <= fill_end;
          end else if (!held || open) begin
            slot[s].released <= slot[s].accepted;
            slot[s].wait_seq <= fill_seq;
          end else if (!fill_ro) begin
            slot[s].wait_seq <= fill_seq;
          end
        end else if (open) begin
          slot[s].released <= slot[s].accepted;
        end
        if (failed) begin
          slot[s].err_valid <= 1'b1;
          slot[s].err_resp  <= fail_resp;
        end else if (expired) begin
          slot[s].err_valid <= 1'b1;
          slot[s].err_resp  <= AXI_SLVERR;
        end
      end
    end
  end

  // lookups
  logic [SLOT_W-1:0] head_slot;

  assign look_lines = slot[look_slot].lines;
  assign look_accepted = slot[look_slot].accepted;
  assign look_next_line = slot[look_slot].next_line;
  assign look_next_addr = slot[look_slot].next_addr;
  assign look_remaining = slot[look_slot].remaining;

  assign head_slot = head_ptr[SLOT_W-1:0];
  assign head_lines = slot[head_slot].lines;
  assign head_released = slot[head_slot].released;
  assign head_accepted = slot[head_slot].accepted;
  assign head_err_valid = slot[head_slot].err_valid;
  assign head_err_resp = slot[head_slot].err_resp;
  assign head_killed = slot[head_slot].killed;

endmodule
