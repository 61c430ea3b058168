// Unit testbench of the DLLP transmit store
module ptm_dllp_tx_tb
  import ptm_pkg::*;
#(
    parameter int DLLP_W = 16
);

  localparam int BEATS = DLLP_BITS / DLLP_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  ptm_ctrl_if ctrl_bus ();
  ptm_event_if events ();
  ptm_pick_if pick ();

  logic              dllp_valid;
  logic [DLLP_W-1:0] dllp_data;
  logic              dllp_ofc;
  logic              nio_req;

  ptm_dllp_tx #(
      .DLLP_W(DLLP_W)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl             (ctrl_bus.unit),
      .ev               (events.dllp_tx_src),
      .pick             (pick.store),
      .fdi_lp_dllp_valid(dllp_valid),
      .fdi_lp_dllp      (dllp_data),
      .fdi_lp_dllp_ofc  (dllp_ofc),
      .fdi_pl_nio_req   (nio_req)
  );

  // Test selection
  string test_name;
  string case_name;
  int seed;
  int errors;
  longint cycle;

  // Driven control
  ptm_link_e link_state;
  ptm_cls_row_t [CLS_ROWS-1:0] table_rows;
  logic [TIMER_W-1:0] refresh_period;
  logic pick_now;

  initial begin
    link_state = LINK_RESET;
    table_rows = '0;
    refresh_period = REFRESH_RESET;
    pick_now = 1'b0;
    dllp_valid = 1'b0;
    dllp_data = '0;
    dllp_ofc = 1'b0;
  end

  always_comb begin
    ctrl_bus.state = link_state;
    ctrl_bus.mode_lo = 1'b0;
    ctrl_bus.cfg.ack_delay = ACK_DELAY_RESET;
    ctrl_bus.cfg.nak_retry = NAK_RETRY_RESET;
    ctrl_bus.cfg.replay_timeout = REPLAY_TIMEOUT_RESET;
    ctrl_bus.cfg.refresh = refresh_period;
    ctrl_bus.cfg.nak_run = NAK_RUN_RESET;
    ctrl_bus.cls = table_rows;
    // the output register loads no flit while the link is in Reset
    pick.pick = pick_now && link_state != LINK_RESET;
  end

  //--------------------------------------------------------------------------
  // Reference model
  //--------------------------------------------------------------------------

  // The model steps at every rising edge. Edge e is the edge at which `cycle` reads e, and a step
  // sees the values of the cycle that ends at e, which the unit samples at e.

  typedef struct {
    logic        valid;
    logic [31:0] value;
    logic        ofc;
    longint      fill_edge;
  } slot_t;

  typedef struct {
    int dllp_in;
    int dllp_sent;
    int replaced;
    int drop_noreplace;
    int drop_unclassified;
    int drop_zero;
    int drop_ofc_bit31;
    int drop_ofc_change;
    int nio_req;
  } counts_t;

  bit trace;

  slot_t slots[SLOTS];
  int order[$];
  logic model_nio;
  counts_t expected;
  counts_t seen;

  // deserializer, and the DLLP between its last beat and its accept edge
  int beat_count;
  logic [31:0] partial_value;
  logic partial_ofc;
  logic partial_ofc_changed;
  logic pending_valid;
  logic [31:0] pending_value;
  logic pending_ofc;
  logic pending_ofc_changed;
  longint pending_last_edge;

  longint picked_total;
  int same_cycle_meets;

  // port events by edge number, for the directed tests
  longint last_beat_edge[logic [31:0]];
  longint taken_edge[logic [31:0]];
  logic [31:0] taken_value[longint];
  longint rise_edges[$];
  longint fall_edges[$];
  longint refresh_edge;
  longint reset_edge;
  logic port_nio_before;
  logic [TIMER_W-1:0] refresh_before;
  ptm_link_e state_before;

  function automatic void flush_model();
    foreach (slots[s]) slots[s].valid = 1'b0;
    order.delete();
    beat_count = 0;
    partial_value = '0;
    partial_ofc = 1'b0;
    partial_ofc_changed = 1'b0;
    pending_valid = 1'b0;
    model_nio = 1'b0;
  endfunction

  function automatic ptm_cls_result_t classify(input logic [7:0] byte0, input logic ofc,
                                               input ptm_cls_row_t [CLS_ROWS-1:0] rows);
    ptm_cls_result_t result;
    int first;
    result = '0;
    first  = ofc ? CLS_ROWS_PER_KIND : 0;
    for (int row = first + CLS_ROWS_PER_KIND - 1; row >= first; row--) begin
      if (rows[row].valid && ((byte0 & rows[row].mask) == (rows[row].match & rows[row].mask))) begin
        result.hit = 1'b1;
        result.slot = rows[row].slot;
        result.replace = rows[row].replace;
      end
    end
    return result;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // Checks and slot update for one DLLP at its accept edge. A slot picked at this edge is empty
  // by now, so the DLLP is stored and starts a new timer.
  task automatic accept(input logic [31:0] value, input logic ofc, input logic ofc_changed,
                        input longint last_edge, input ptm_cls_row_t [CLS_ROWS-1:0] rows,
                        input int picked_slot);
    ptm_cls_result_t result;
    int slot;
    expected.dllp_in++;
    if (ofc_changed) begin
      expected.drop_ofc_change++;
      return;
    end
    if (value == '0) begin
      expected.drop_zero++;
      return;
    end
    if (ofc && value[MARKER_BIT]) begin
      expected.drop_ofc_bit31++;
      return;
    end
    result = classify(value[7:0], ofc, rows);
    if (!result.hit) begin
      expected.drop_unclassified++;
      return;
    end
    slot = result.slot;
    if (slot == picked_slot) same_cycle_meets++;
    if (slots[slot].valid) begin
      if (!result.replace) begin
        expected.drop_noreplace++;
        return;
      end
      expected.replaced++;
      slots[slot].value = value;
      slots[slot].ofc   = ofc;
    end else begin
      slots[slot].valid = 1'b1;
      slots[slot].value = value;
      slots[slot].ofc = ofc;
      slots[slot].fill_edge = last_edge;
      order.push_back(slot);
    end
  endtask

  // One edge: compare the outputs of the cycle that ends here, then apply in order the pick, the
  // refresh request, the accept of the DLLP whose last beat came at the edge before, and this
  // edge's beat.
  task automatic model_edge(input logic reset_low, input ptm_link_e state, input logic in_valid,
                            input logic [DLLP_W-1:0] in_data, input logic in_ofc,
                            input logic pick_in, input logic [TIMER_W-1:0] refresh,
                            input ptm_cls_row_t [CLS_ROWS-1:0] rows);
    logic waiting;
    logic commit;
    logic nio_next;
    int   head;

    waiting = order.size() != 0;
    head = waiting ? order[0] : -1;

    // the pick port is only read outside Reset
    if (nio_req !== model_nio) fail($sformatf("nio_req %b, model %b", nio_req, model_nio));
    if (!reset_low && state != LINK_RESET) begin
      if (pick.avail !== waiting) begin
        fail($sformatf("avail %b, model %b", pick.avail, waiting));
      end else if (waiting && (pick.dllp !== slots[head].value || pick.ofc !== slots[head].ofc)) begin
        fail($sformatf(
             "head %h ofc %b, model slot %0d %h ofc %b",
             pick.dllp,
             pick.ofc,
             head,
             slots[head].value,
             slots[head].ofc
             ));
      end
    end

    if (reset_low || state == LINK_RESET) begin
      flush_model();
      return;
    end

    commit = pick_in && waiting;

    // refresh request from the queue as it stands before this edge
    if (refresh == '0) nio_next = 1'b0;
    else if (model_nio) nio_next = !commit;
    else nio_next = waiting && !commit && cycle > slots[head].fill_edge + refresh;
    if (nio_next && !model_nio) expected.nio_req++;
    model_nio = nio_next;

    if (commit) begin
      slots[head].valid = 1'b0;
      void'(order.pop_front());
      expected.dllp_sent++;
      picked_total++;
    end

    if (pending_valid) begin
      accept(pending_value, pending_ofc, pending_ofc_changed, pending_last_edge, rows,
             commit ? head : -1);
      pending_valid = 1'b0;
    end

    if (in_valid) begin
      if (beat_count == 0) begin
        partial_value = '0;
        partial_ofc = in_ofc;
        partial_ofc_changed = 1'b0;
      end else if (in_ofc != partial_ofc) begin
        partial_ofc_changed = 1'b1;
      end
      partial_value[beat_count*DLLP_W+:DLLP_W] = in_data;
      beat_count++;
      if (beat_count == BEATS) begin
        beat_count = 0;
        pending_valid = 1'b1;
        pending_value = partial_value;
        pending_ofc = partial_ofc;
        pending_ofc_changed = partial_ofc_changed;
        pending_last_edge = cycle;
        last_beat_edge[partial_value] = cycle;
      end
    end
  endtask

  function automatic longint head_waited();
    return order.size() == 0 ? 0 : cycle - slots[order[0]].fill_edge;
  endfunction

  // Port events as edges: a change seen first at edge e happened at edge e - 1.
  task automatic log_ports();
    if (pick.pick && pick.avail) begin
      taken_edge[pick.dllp] = cycle;
      taken_value[cycle] = pick.dllp;
    end
    if (nio_req && !port_nio_before) rise_edges.push_back(cycle - 1);
    if (!nio_req && port_nio_before) fall_edges.push_back(cycle - 1);
    if (refresh_period != refresh_before) refresh_edge = cycle;
    if (link_state == LINK_RESET && state_before != LINK_RESET) reset_edge = cycle;
    port_nio_before = nio_req;
    refresh_before = refresh_period;
    state_before = link_state;
  endtask

  always @(posedge clk) begin
    if (trace)
      $display(
          "%0d: rst_n %b state %0d in %b %h ofc %b | pick %b avail %b %h | nio %b model %b | %0d waiting, head waited %0d, refresh %0d | ev %b",
          cycle,
          rst_n,
          link_state,
          dllp_valid,
          dllp_data,
          dllp_ofc,
          pick.pick,
          pick.avail,
          pick.dllp,
          nio_req,
          model_nio,
          order.size(),
          head_waited(),
          refresh_period,
          events.dllp_tx
      );
    log_ports();
    model_edge(!rst_n, link_state, dllp_valid, dllp_data, dllp_ofc, pick.pick, refresh_period,
               table_rows);
    if (!rst_n) begin
      seen = '{default: 0};
      expected = '{default: 0};
    end else begin
      if (events.dllp_tx.dllp_in) seen.dllp_in++;
      if (events.dllp_tx.dllp_sent) seen.dllp_sent++;
      if (events.dllp_tx.replaced) seen.replaced++;
      if (events.dllp_tx.drop_noreplace) seen.drop_noreplace++;
      if (events.dllp_tx.drop_unclassified) seen.drop_unclassified++;
      if (events.dllp_tx.drop_zero) seen.drop_zero++;
      if (events.dllp_tx.drop_ofc_bit31) seen.drop_ofc_bit31++;
      if (events.dllp_tx.drop_ofc_change) seen.drop_ofc_change++;
      if (events.dllp_tx.nio_req) seen.nio_req++;
    end
    cycle++;
  end

  // expected edges in the directed tests
  function automatic longint first_after(input longint edges[$], input longint after);
    foreach (edges[i]) if (edges[i] > after) return edges[i];
    return -1;
  endfunction

  task automatic expect_edge(input string what, input longint seen_edge, input longint wanted);
    if (seen_edge != wanted)
      fail($sformatf("%s at edge %0d, expected at edge %0d", what, seen_edge, wanted));
  endtask

  function automatic longint latest(input longint first, input longint second);
    return first > second ? first : second;
  endfunction

  //--------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------

  int unsigned stall_permille;
  int unsigned pick_permille;
  bit pick_free_run;
  int unsigned serial;

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // one DLLP over BEATS beats, with random stalls between them when asked
  task automatic send_dllp(input logic [31:0] value, input logic ofc, input bit flip_ofc = 1'b0,
                           input int stall_max = 0);
    for (int beat = 0; beat < BEATS; beat++) begin
      if (stall_max > 0 && $urandom_range(999) < stall_permille) begin
        dllp_valid <= 1'b0;
        wait_cycles($urandom_range(stall_max, 1));
      end
      dllp_valid <= 1'b1;
      dllp_data  <= value[beat*DLLP_W+:DLLP_W];
      dllp_ofc   <= (flip_ofc && beat == BEATS - 1) ? !ofc : ofc;
      @(posedge clk);
    end
    dllp_valid <= 1'b0;
  endtask

  // unique value for a given byte 0, so a pick tells which DLLP it was
  function automatic logic [31:0] make_dllp(input logic [7:0] byte0, input logic ofc);
    logic [31:0] value;
    serial++;
    value = {serial[22:0], 1'b0, byte0};
    value[31] = ofc ? 1'b0 : serial[23];
    value[8] = 1'b1;
    return value;
  endfunction

  function automatic ptm_cls_row_t row(input logic [7:0] match, input logic [7:0] mask,
                                       input int slot, input bit replace);
    ptm_cls_row_t result;
    result.valid = 1'b1;
    result.replace = replace;
    result.slot = slot[SLOT_W-1:0];
    result.mask = mask;
    result.match = match;
    return result;
  endfunction

  // Default table: byte 0 = {type, slot}; types 0..3 replace, 4..7 do not. The OFC half maps
  // the same byte 0 to the same slot, so an Update_FC and its OFC share a slot.
  task automatic load_default_table();
    ptm_cls_row_t [CLS_ROWS-1:0] rows;
    rows = '0;
    for (int s = 0; s < SLOTS; s++) begin
      rows[s] = row({4'(s), 4'h0}, 8'hF0, s, s < 8);
      rows[CLS_ROWS_PER_KIND+s] = row({4'(s), 4'h0}, 8'hF0, s, s < 8);
    end
    table_rows <= rows;
    @(posedge clk);
  endtask

  // random pick pulses, at most one every other cycle like the RDI output register
  initial begin
    pick_free_run = 1'b0;
    pick_permille = 0;
    forever begin
      @(posedge clk);
      if (pick_free_run && !pick_now && $urandom_range(999) < pick_permille) pick_now <= 1'b1;
      else if (pick_free_run) pick_now <= 1'b0;
    end
  end

  task automatic pick_once();
    pick_now <= 1'b1;
    @(posedge clk);
    pick_now <= 1'b0;
  endtask

  task automatic drain(input int max_cycles = 400);
    int spent;
    spent = 0;
    while ((order.size() != 0 || pending_valid) && spent < max_cycles) begin
      pick_once();
      @(posedge clk);
      spent += 2;
    end
    if (order.size() != 0) fail("store did not drain");
  endtask

  task automatic link_up();
    link_state <= LINK_RESET;
    wait_cycles(4);
    link_state <= LINK_ACTIVE;
    @(posedge clk);
  endtask

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  task automatic test_basic();
    load_default_table();
    for (int s = 0; s < 6; s++) send_dllp(make_dllp({4'(s), 4'h3}, 1'b0), 1'b0);
    send_dllp(make_dllp(8'h25, 1'b1), 1'b1);
    wait_cycles(4);
    drain();
  endtask

  task automatic test_straddle();
    load_default_table();
    stall_permille = 700;
    for (int n = 0; n < 200; n++) begin
      logic [7:0] byte0;
      byte0 = {4'($urandom_range(SLOTS - 1)), 4'($urandom_range(15))};
      send_dllp(make_dllp(byte0, 1'b0), $urandom_range(1), 1'b0, 5);
      if ($urandom_range(3) == 0) pick_once();
    end
    wait_cycles(4);
    drain();
  endtask

  task automatic test_drops();
    load_default_table();
    send_dllp(32'h0, 1'b0);
    send_dllp(32'h0, 1'b1);
    send_dllp(32'h8000_1234 | 32'h30, 1'b1);
    send_dllp(make_dllp(8'h31, 1'b0), 1'b0, 1'b1);
    send_dllp(make_dllp(8'h42, 1'b1), 1'b1, 1'b1);
    // unclassified: no row for this byte 0 once row 5 is invalid
    table_rows[5].valid <= 1'b0;
    table_rows[CLS_ROWS_PER_KIND+5].valid <= 1'b0;
    @(posedge clk);
    send_dllp(make_dllp(8'h51, 1'b0), 1'b0);
    send_dllp(make_dllp(8'h52, 1'b1), 1'b1);
    // a kept one in between, to show drops leave the store alone
    send_dllp(make_dllp(8'h61, 1'b0), 1'b0);
    wait_cycles(4);
    drain();
  endtask

  task automatic test_classify();
    ptm_cls_row_t [CLS_ROWS-1:0] rows;

    // overlapping rows: the lowest-numbered valid match wins, masks compare only their bits
    rows = '0;
    rows[3] = row(8'hA0, 8'hF0, 9, 1'b1);
    rows[7] = row(8'hA5, 8'hFF, 2, 1'b1);
    rows[2] = row(8'hA5, 8'hFF, 4, 1'b1);
    rows[2].valid = 1'b0;
    rows[10] = row(8'h00, 8'h00, 11, 1'b0);
    rows[CLS_ROWS_PER_KIND+0] = row(8'h0F, 8'h0F, 12, 1'b1);
    rows[CLS_ROWS_PER_KIND+15] = row(8'h00, 8'h00, 13, 1'b1);
    table_rows <= rows;
    @(posedge clk);
    send_dllp(make_dllp(8'hA5, 1'b0), 1'b0);
    send_dllp(make_dllp(8'hB5, 1'b0), 1'b0);
    send_dllp(make_dllp(8'h3F, 1'b1), 1'b1);
    send_dllp(make_dllp(8'h30, 1'b1), 1'b1);
    send_dllp(make_dllp(8'h3F, 1'b0), 1'b0);
    wait_cycles(4);
    drain();

    // every row alone, each kind, with random match and mask
    for (int index = 0; index < CLS_ROWS; index++) begin
      logic [7:0] match;
      logic [7:0] mask;
      logic kind;
      match = 8'($urandom);
      mask = 8'($urandom);
      kind = index >= CLS_ROWS_PER_KIND;
      rows = '0;
      rows[index] = row(match, mask, $urandom_range(SLOTS - 1), 1'b1);
      table_rows <= rows;
      @(posedge clk);
      send_dllp(make_dllp(match, kind), kind);
      send_dllp(make_dllp(match ^ 8'h01, kind), kind);
      send_dllp(make_dllp(match, !kind), !kind);
      wait_cycles(3);
      drain();
    end
  endtask

  // Row changes meet lookups: the lookup uses the row it sees in its own cycle.
  task automatic test_table_write();
    load_default_table();
    for (int offset = -2; offset <= 2; offset++) begin
      fork
        send_dllp(make_dllp(8'h73, 1'b0), 1'b0);
        begin
          wait_cycles(BEATS - 1 + offset);
          table_rows[7].slot <= 4'd1;
          @(posedge clk);
        end
      join
      wait_cycles(4);
      drain();
      load_default_table();
    end
  endtask

  // A newer value replaces a waiting one in its queue place, or is dropped when the row says so.
  task automatic test_replace();
    load_default_table();
    send_dllp(make_dllp(8'h11, 1'b0), 1'b0);
    send_dllp(make_dllp(8'h22, 1'b0), 1'b0);
    send_dllp(make_dllp(8'h91, 1'b0), 1'b0);
    send_dllp(make_dllp(8'h33, 1'b0), 1'b0);
    send_dllp(make_dllp(8'h12, 1'b0), 1'b0);
    send_dllp(make_dllp(8'h13, 1'b1), 1'b1);
    send_dllp(make_dllp(8'h92, 1'b0), 1'b0);
    send_dllp(make_dllp(8'h93, 1'b1), 1'b1);
    wait_cycles(4);
    pick_once();
    send_dllp(make_dllp(8'h14, 1'b0), 1'b0);
    wait_cycles(4);
    drain();
  endtask

  // Accept and pick of one slot around the same cycle, with the slot at the queue head
  task automatic test_same_cycle();
    load_default_table();
    for (int replace = 0; replace < 2; replace++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        logic [7:0] byte0;
        byte0 = replace ? 8'h24 : 8'hA4;
        send_dllp(make_dllp(byte0, 1'b0), 1'b0);
        send_dllp(make_dllp(8'h35, 1'b0), 1'b0);
        wait_cycles(3);
        fork
          begin
            wait_cycles(2);
            send_dllp(make_dllp(byte0 + 8'h1, 1'b0), 1'b0);
          end
          begin
            wait_cycles(2 + BEATS - 1 + offset);
            pick_once();
          end
        join
        wait_cycles(4);
        drain();
      end
    end
    if (same_cycle_meets == 0) fail("no accept met a pick of its slot");
  endtask

  task automatic test_refresh();
    load_default_table();
    refresh_period <= 16'd40;
    @(posedge clk);
    send_dllp(make_dllp(8'h21, 1'b0), 1'b0);
    send_dllp(make_dllp(8'h31, 1'b0), 1'b0);
    wait_cycles(60);
    pick_once();
    wait_cycles(60);
    pick_once();
    wait_cycles(10);
    refresh_period <= 16'd3;
    send_dllp(make_dllp(8'h41, 1'b0), 1'b0);
    wait_cycles(20);
    drain();
    if (seen.nio_req == 0) fail("nio_req never raised");
  endtask

  task automatic test_flush();
    load_default_table();
    for (int s = 0; s < 5; s++) send_dllp(make_dllp({4'(s), 4'h1}, 1'b0), 1'b0);
    // reset in mid-DLLP: the half DLLP is dropped and framing restarts
    dllp_valid <= 1'b1;
    dllp_data  <= DLLP_W'(32'h0000_0161);
    dllp_ofc   <= 1'b0;
    link_state <= LINK_RESET;
    @(posedge clk);
    dllp_valid <= 1'b0;
    wait_cycles(5);
    if (pick.avail) fail("avail after flush");
    link_state <= LINK_ACTIVE;
    // an accept in the first cycle after the link is up again
    send_dllp(make_dllp(8'h71, 1'b0), 1'b0);
    send_dllp(make_dllp(8'h81, 1'b0), 1'b0);
    wait_cycles(4);
    drain();
    // reset with a pick and an accept in flight
    send_dllp(make_dllp(8'h91, 1'b0), 1'b0);
    fork
      send_dllp(make_dllp(8'hA1, 1'b0), 1'b0);
      pick_once();
    join
    link_state <= LINK_RESET;
    wait_cycles(3);
    link_state <= LINK_ACTIVE;
    send_dllp(make_dllp(8'hB1, 1'b0), 1'b0);
    wait_cycles(4);
    drain();
    // Retrain keeps the slots and takes DLLPs, including one straddling the change
    send_dllp(make_dllp(8'h15, 1'b0), 1'b0);
    fork
      send_dllp(make_dllp(8'h25, 1'b1), 1'b1);
      link_state <= LINK_RETRAIN;
    join
    send_dllp(make_dllp(8'h35, 1'b0), 1'b0);
    wait_cycles(6);
    link_state <= LINK_ACTIVE;
    wait_cycles(2);
    drain();

    // unit reset alone in mid-traffic; the counts start again with it
    wait_cycles(4);
    compare_counts();
    send_dllp(make_dllp(8'hC1, 1'b0), 1'b0);
    rst_n <= 1'b0;
    link_state <= LINK_RESET;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);
    link_state <= LINK_ACTIVE;
    send_dllp(make_dllp(8'hD1, 1'b0), 1'b0);
    wait_cycles(4);
    drain();
  endtask

  task automatic random_table();
    ptm_cls_row_t [CLS_ROWS-1:0] rows;
    rows = '0;
    for (int index = 0; index < CLS_ROWS; index++) begin
      rows[index] =
          row(8'($urandom), 8'($urandom) & 8'hF0, $urandom_range(SLOTS - 1), $urandom_range(1));
      rows[index].valid = $urandom_range(9) != 0;
    end
    rows[CLS_ROWS_PER_KIND-1] = row(8'h00, 8'h00, $urandom_range(SLOTS - 1), 1'b1);
    table_rows <= rows;
    @(posedge clk);
  endtask

  task automatic random_refresh();
    int choice;
    choice = $urandom_range(4);
    case (choice)
      0: refresh_period <= '0;
      1: refresh_period <= 16'd1;
      2: refresh_period <= 16'($urandom_range(3, 2));
      default: refresh_period <= 16'($urandom_range(80, 4));
    endcase
  endtask

  task automatic test_random();
    random_table();
    stall_permille = 300;
    pick_permille  = 400;
    pick_free_run  = 1'b1;
    refresh_period <= 16'($urandom_range(60, 10));
    for (int n = 0; n < 3000; n++) begin
      logic ofc;
      logic [7:0] byte0;
      int fault;

      // phases without picks let the refresh request rise
      if (n % 250 == 0) pick_permille = $urandom_range(3) == 0 ? 0 : 400;
      if ($urandom_range(149) == 0) random_refresh();

      ofc   = $urandom_range(1);
      byte0 = 8'($urandom);
      fault = $urandom_range(99);
      if (fault == 0) send_dllp(32'h0, ofc);
      else if (fault == 1) send_dllp(make_dllp(byte0, 1'b0) | 32'h8000_0000, 1'b1);
      else if (fault == 2) send_dllp(make_dllp(byte0, ofc), ofc, DLLP_W < 32, 0);
      else send_dllp(make_dllp(byte0, ofc), ofc, 1'b0, 3);
      if ($urandom_range(999) == 0) random_table();
      if ($urandom_range(1999) == 0) begin
        link_state <= LINK_RESET;
        wait_cycles($urandom_range(4, 1));
        link_state <= LINK_ACTIVE;
      end
      if ($urandom_range(3) == 0) wait_cycles($urandom_range(6));
    end
    pick_free_run = 1'b0;
    pick_now <= 1'b0;
    wait_cycles(4);
    drain(1000);
  endtask

  function automatic longint beat_edge(input logic [31:0] value);
    return last_beat_edge.exists(value) ? last_beat_edge[value] : -1;
  endfunction

  function automatic longint take_edge(input logic [31:0] value);
    return taken_edge.exists(value) ? taken_edge[value] : -1;
  endfunction

  // Refresh request at one period. The request rises at the later of F + n + 1 and the edge after
  // the pick that moved its slot to the head, never at a pick of that slot, and falls at a pick.
  task automatic refresh_case(input int period, input bit full);
    logic [31:0] first;
    logic [31:0] second;
    longint pick_edge;
    longint last;

    refresh_period <= TIMER_W'(period);
    wait_cycles(2);

    // one DLLP alone
    first = make_dllp(8'h21, 1'b0);
    send_dllp(first, 1'b0);
    wait_cycles(period + 4);
    pick_once();
    wait_cycles(2);
    expect_edge("rise", first_after(rise_edges, beat_edge(first)), beat_edge(first) + period + 1);
    expect_edge("fall", first_after(fall_edges, beat_edge(first)), take_edge(first));
    if (!full) return;

    // a pick at the rise edge itself
    first = make_dllp(8'h22, 1'b0);
    send_dllp(first, 1'b0);
    wait_cycles(period);
    pick_once();
    wait_cycles(4);
    expect_edge("pick", take_edge(first), beat_edge(first) + period + 1);
    expect_edge("rise at a pick", first_after(rise_edges, beat_edge(first)), -1);

    // two waiting: low for one cycle between the requests
    first  = make_dllp(8'h23, 1'b0);
    second = make_dllp(8'h34, 1'b0);
    send_dllp(first, 1'b0);
    send_dllp(second, 1'b0);
    wait_cycles(period + 4);
    pick_once();
    wait_cycles(4);
    pick_edge = take_edge(first);
    expect_edge("fall", first_after(fall_edges, beat_edge(second)), pick_edge);
    expect_edge("second rise", first_after(rise_edges, pick_edge), pick_edge + 1);
    pick_once();
    wait_cycles(4);
    expect_edge("second fall", first_after(fall_edges, pick_edge), take_edge(second));
    expect_edge("rise with the queue empty", first_after(rise_edges, take_edge(second)), -1);

    // head change soon after the second DLLP arrives
    first  = make_dllp(8'h25, 1'b0);
    second = make_dllp(8'h36, 1'b0);
    send_dllp(first, 1'b0);
    send_dllp(second, 1'b0);
    pick_once();
    wait_cycles(period + 4);
    pick_edge = take_edge(first);
    expect_edge("pick", pick_edge, beat_edge(second) + 1);
    last = latest(beat_edge(second) + period + 1, pick_edge + 1);
    expect_edge("rise after the head change", first_after(rise_edges, pick_edge), last);
    pick_once();
    wait_cycles(4);

    // The period drops to n in the cycle the head is picked, so the head never raises the
    // request and the second slot, waiting well past n, raises it at the edge after the pick.
    refresh_period <= 16'd2000;
    first  = make_dllp(8'h27, 1'b0);
    second = make_dllp(8'h38, 1'b0);
    send_dllp(first, 1'b0);
    send_dllp(second, 1'b0);
    wait_cycles(period + 10);
    fork
      begin
        refresh_period <= TIMER_W'(period);
        @(posedge clk);
      end
      pick_once();
    join
    wait_cycles(4);
    pick_edge = take_edge(first);
    expect_edge("pick", pick_edge, refresh_edge);
    expect_edge("rise after the pick", first_after(rise_edges, beat_edge(second)), pick_edge + 1);
    pick_once();
    wait_cycles(4);

    // a shorter period written during the wait applies from the next edge
    refresh_period <= 16'd2000;
    first = make_dllp(8'h29, 1'b0);
    send_dllp(first, 1'b0);
    wait_cycles(period + 10);
    refresh_period <= TIMER_W'(period);
    wait_cycles(4);
    expect_edge("rise after the write", first_after(rise_edges, beat_edge(first)), refresh_edge);

    // a longer period written while the request is high leaves it high until the pick
    refresh_period <= 16'd2000;
    wait_cycles(4);
    pick_once();
    wait_cycles(2);
    expect_edge("fall", first_after(fall_edges, beat_edge(first)), take_edge(first));

    // a longer period written before the rise delays it
    refresh_period <= TIMER_W'(period);
    wait_cycles(2);
    first = make_dllp(8'h2A, 1'b0);
    send_dllp(first, 1'b0);
    refresh_period <= TIMER_W'(period + 20);
    wait_cycles(period + 24);
    last = beat_edge(first);
    expect_edge("delayed rise", first_after(rise_edges, last), last + period + 21);
    pick_once();
    wait_cycles(4);
  endtask

  task automatic test_refresh_exact();
    logic [31:0] first;
    int periods[5] = '{1, 2, 3, 64, 65535};

    load_default_table();
    foreach (periods[i]) refresh_case(periods[i], periods[i] < 1000);

    // the link entering Reset takes a raised request low at the next edge
    refresh_period <= 16'd2;
    first = make_dllp(8'h21, 1'b0);
    send_dllp(first, 1'b0);
    wait_cycles(6);
    link_state <= LINK_RESET;
    wait_cycles(4);
    expect_edge("fall at Reset", first_after(fall_edges, beat_edge(first)), reset_edge);
    link_state <= LINK_ACTIVE;
    wait_cycles(2);
  endtask

  // REFRESH is 0 from reset in this test.
  task automatic test_refresh_zero();
    logic [31:0] first;
    logic [31:0] second;

    load_default_table();
    first  = make_dllp(8'h21, 1'b0);
    second = make_dllp(8'h32, 1'b0);
    send_dllp(first, 1'b0);
    send_dllp(second, 1'b0);
    wait_cycles(int'(REFRESH_RESET) + 100);
    if (rise_edges.size() != 0) fail("nio_req rose with REFRESH 0");

    // a nonzero write raises the request where it applies, and 0 takes it low there
    refresh_period <= 16'd20;
    wait_cycles(3);
    expect_edge("rise", first_after(rise_edges, beat_edge(second)), refresh_edge);
    wait_cycles(5);
    refresh_period <= '0;
    wait_cycles(3);
    expect_edge("fall", first_after(fall_edges, beat_edge(second)), refresh_edge);
    wait_cycles(20);
    expect_edge("rise with REFRESH 0", first_after(rise_edges, refresh_edge), -1);

    // REFRESH 1, then 0 written for the cycle of a pick
    refresh_period <= 16'd1;
    wait_cycles(3);
    expect_edge("rise", first_after(rise_edges, refresh_edge - 1), refresh_edge);
    fork
      begin
        refresh_period <= '0;
        @(posedge clk);
      end
      pick_once();
    join
    wait_cycles(10);
    expect_edge("pick", take_edge(first), refresh_edge);
    expect_edge("fall", first_after(fall_edges, refresh_edge - 1), refresh_edge);
    expect_edge("rise with REFRESH 0", first_after(rise_edges, refresh_edge), -1);

    // back on with the second slot long waiting
    refresh_period <= 16'd5;
    wait_cycles(3);
    expect_edge("rise", first_after(rise_edges, refresh_edge - 1), refresh_edge);
    pick_once();
    wait_cycles(2);
    expect_edge("fall", first_after(fall_edges, refresh_edge), take_edge(second));

    // a DLLP that arrives while the timer is off counts from its own last beat
    refresh_period <= '0;
    wait_cycles(2);
    first = make_dllp(8'h23, 1'b0);
    send_dllp(first, 1'b0);
    refresh_period <= 16'd3;
    wait_cycles(10);
    expect_edge("rise", first_after(rise_edges, beat_edge(first)), beat_edge(first) + 4);
    refresh_period <= '0;
    wait_cycles(2);
    drain();
  endtask

  // beats up to the last one, a gap of three cycles, then the last beat
  task automatic send_split(input logic [31:0] value);
    for (int beat = 0; beat < BEATS; beat++) begin
      if (beat == BEATS - 1) begin
        dllp_valid <= 1'b0;
        wait_cycles(3);
      end
      dllp_valid <= 1'b1;
      dllp_data  <= value[beat*DLLP_W+:DLLP_W];
      dllp_ofc   <= 1'b0;
      @(posedge clk);
    end
    dllp_valid <= 1'b0;
  endtask

  // A DLLP with its last beat at edge L is accepted at L + 1 and can be taken from L + 2 on.
  task automatic test_eligible_exact();
    logic [31:0] first;
    logic [31:0] second;
    logic [31:0] third;
    longint last;
    int replaced_before;
    int refused_before;

    load_default_table();
    refresh_period <= 16'd3;

    // pick at L + 1 into an empty queue takes nothing
    first = make_dllp(8'h21, 1'b0);
    fork
      send_dllp(first, 1'b0);
      begin
        wait_cycles(BEATS);
        pick_once();
      end
    join
    wait_cycles(3);
    pick_once();
    wait_cycles(2);
    last = beat_edge(first);
    if (taken_value.exists(last + 1)) fail("a pick at L + 1 took a DLLP from an empty queue");
    expect_edge("pick", take_edge(first), last + 5);

    // pick at L + 2 takes it
    first = make_dllp(8'h22, 1'b0);
    fork
      send_dllp(first, 1'b0);
      begin
        wait_cycles(BEATS + 1);
        pick_once();
      end
    join
    wait_cycles(2);
    expect_edge("pick", take_edge(first), beat_edge(first) + 2);

    // the same with a gap before the last beat
    first = make_dllp(8'h23, 1'b0);
    fork
      send_split(first);
      begin
        wait_cycles(BEATS + 3);
        pick_once();
        pick_once();
      end
    join
    wait_cycles(2);
    last = beat_edge(first);
    if (taken_value.exists(last + 1)) fail("a pick at L + 1 took a DLLP from an empty queue");
    expect_edge("pick", take_edge(first), last + 2);

    // with an older slot waiting, L + 1 takes the older one
    second = make_dllp(8'h44, 1'b0);
    first  = make_dllp(8'h24, 1'b0);
    send_dllp(second, 1'b0);
    wait_cycles(3);
    fork
      send_dllp(first, 1'b0);
      begin
        wait_cycles(BEATS);
        pick_once();
        wait_cycles(1);
        pick_once();
      end
    join
    wait_cycles(2);
    expect_edge("older pick", take_edge(second), beat_edge(first) + 1);
    expect_edge("pick", take_edge(first), beat_edge(first) + 3);

    // only waiting slot picked at the accept edge A, new DLLP taken at A + 1
    second = make_dllp(8'h65, 1'b0);
    first  = make_dllp(8'h25, 1'b0);
    send_dllp(second, 1'b0);
    wait_cycles(3);
    fork
      send_dllp(first, 1'b0);
      begin
        wait_cycles(BEATS);
        pick_once();
        pick_once();
      end
    join
    wait_cycles(2);
    expect_edge("older pick", take_edge(second), beat_edge(first) + 1);
    expect_edge("pick", take_edge(first), beat_edge(first) + 2);

    // An accept that meets the pick of its own slot: the pick takes the old value, and the new one
    // is stored at the tail, neither replaced nor refused. Slot 3 replaces, slot 11 does not.
    for (int replace = 1; replace >= 0; replace--) begin
      logic [7:0] byte0;
      byte0  = replace ? 8'h31 : 8'hB1;
      second = make_dllp(byte0, 1'b0);
      third  = make_dllp(8'h52, 1'b0);
      first  = make_dllp(byte0 + 8'h1, 1'b0);
      send_dllp(second, 1'b0);
      send_dllp(third, 1'b0);
      wait_cycles(4);
      replaced_before = seen.replaced;
      refused_before  = seen.drop_noreplace;
      fork
        send_dllp(first, 1'b0);
        begin
          wait_cycles(BEATS);
          pick_once();
          wait_cycles(1);
          pick_once();
          wait_cycles(1);
          pick_once();
        end
      join
      wait_cycles(4);
      last = beat_edge(first);
      expect_edge("old value", take_edge(second), last + 1);
      expect_edge("next slot", take_edge(third), last + 3);
      expect_edge("new value", take_edge(first), last + 5);
      if (seen.replaced != replaced_before || seen.drop_noreplace != refused_before)
        fail("an accept meeting the pick of its slot was counted as replaced or refused");
    end

    // slot 3 alone: the new value waits at the head for the next pick
    second = make_dllp(8'h33, 1'b0);
    first  = make_dllp(8'h34, 1'b0);
    send_dllp(second, 1'b0);
    wait_cycles(4);
    fork
      send_dllp(first, 1'b0);
      begin
        wait_cycles(BEATS);
        pick_once();
        pick_once();
      end
    join
    wait_cycles(2);
    expect_edge("old value", take_edge(second), beat_edge(first) + 1);
    expect_edge("new value", take_edge(first), beat_edge(first) + 2);

    // a replacement accepted at A is what a pick at A + 1 takes
    third  = make_dllp(8'h56, 1'b0);
    second = make_dllp(8'h36, 1'b0);
    first  = make_dllp(8'h37, 1'b0);
    send_dllp(third, 1'b0);
    send_dllp(second, 1'b0);
    wait_cycles(4);
    fork
      send_dllp(first, 1'b0);
      begin
        wait_cycles(BEATS);
        pick_once();
        pick_once();
      end
    join
    wait_cycles(4);
    expect_edge("head pick", take_edge(third), beat_edge(first) + 1);
    expect_edge("replacement", take_edge(first), beat_edge(first) + 2);
    if (taken_edge.exists(second)) fail("the replaced value was sent");
    drain();
  endtask

  //--------------------------------------------------------------------------
  // Run
  //--------------------------------------------------------------------------

  task automatic compare_counts();
    if (seen.dllp_sent != expected.dllp_sent)
      fail($sformatf("dllp_sent %0d, model %0d", seen.dllp_sent, expected.dllp_sent));
    if (seen.replaced != expected.replaced)
      fail($sformatf("replaced %0d, model %0d", seen.replaced, expected.replaced));
    if (seen.drop_noreplace != expected.drop_noreplace)
      fail($sformatf("drop_noreplace %0d, model %0d", seen.drop_noreplace, expected.drop_noreplace
           ));
    if (seen.drop_unclassified != expected.drop_unclassified)
      fail($sformatf(
           "drop_unclassified %0d, model %0d", seen.drop_unclassified, expected.drop_unclassified));
    if (seen.drop_zero != expected.drop_zero)
      fail($sformatf("drop_zero %0d, model %0d", seen.drop_zero, expected.drop_zero));
    if (seen.drop_ofc_bit31 != expected.drop_ofc_bit31)
      fail($sformatf("drop_ofc_bit31 %0d, model %0d", seen.drop_ofc_bit31, expected.drop_ofc_bit31
           ));
    if (seen.drop_ofc_change != expected.drop_ofc_change)
      fail($sformatf(
           "drop_ofc_change %0d, model %0d", seen.drop_ofc_change, expected.drop_ofc_change));
    if (seen.nio_req != expected.nio_req)
      fail($sformatf("nio_req events %0d, model %0d", seen.nio_req, expected.nio_req));
    if (seen.dllp_in != expected.dllp_in)
      fail($sformatf("dllp_in %0d, model %0d", seen.dllp_in, expected.dllp_in));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    // several list lines may run one case with different settings
    if (!$value$plusargs("CASE=%s", case_name)) case_name = test_name;
    trace = $test$plusargs("TRACE");
    process::self().srandom(seed);
    stall_permille = 0;
    serial = 0;
    if (case_name == "refresh_zero") refresh_period <= '0;

    wait_cycles(3);
    rst_n <= 1'b1;
    link_up();

    case (case_name)
      "basic": test_basic();
      "straddle": test_straddle();
      "drops": test_drops();
      "classify": test_classify();
      "table_write": test_table_write();
      "replace": test_replace();
      "same_cycle": test_same_cycle();
      "refresh": test_refresh();
      "flush": test_flush();
      "random": test_random();
      "refresh_exact": test_refresh_exact();
      "refresh_zero": test_refresh_zero();
      "eligible_exact": test_eligible_exact();
      default: fail($sformatf("unknown test case %s", case_name));
    endcase

    wait_cycles(8);
    compare_counts();
    $display("dllp_tx %s DLLP_W=%0d: %0d picked, %0d same-cycle accept and pick, %0d nio_req",
             test_name, DLLP_W, picked_total, same_cycle_meets, rise_edges.size());
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #50ms;
    $error("time limit");
    $finish;
  end

endmodule
