// One protocol stack behind an arbiter: flits on sN_lp_data and DLLPs on sN_lp_dllp
module ptm_sys_stack_driver
  import ptm_pkg::*;
  import ptm_tb_pkg::*;
  import ptm_sys_pkg::*;
#(
    parameter int SIDE   = 0,
    parameter int STACK  = 0,
    parameter int DLLP_W = 16
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [       1:0] state,
    output logic              lp_valid,
    output beat_t             lp_data,
    input  logic              pl_trdy,
    output logic              lp_dllp_valid,
    output logic [DLLP_W-1:0] lp_dllp,
    output logic              lp_dllp_ofc,
    input  logic              pl_nio_req
);

  localparam int DLLP_BEATS = DLLP_BITS / DLLP_W;

  ptm_rng rng;
  ptm_rng dllp_rng;
  flit_t flit;
  int serial;
  bit have_flit;
  bit beat_one;
  bit up;

  logic [31:0] dllp_word;
  bit dllp_is_ofc;
  bit dllp_toggle;
  bit dllp_raw;
  int dllp_serial;
  int dllp_beat;
  longint last_dllp_start = -1000;
  bit next_ofc;

  // a DLLP whose last beat was sampled at the previous edge, waiting for its accept edge
  typedef struct {
    bit valid;
    bit raw;
    bit toggle;
    bit ofc;
    logic [31:0] word;
    int serial;
    longint last_beat;
  } completed_t;

  completed_t completed;

  initial begin
    lp_valid = 1'b0;
    lp_data = '0;
    lp_dllp_valid = 1'b0;
    lp_dllp = '0;
    lp_dllp_ofc = 1'b0;
  end

  function automatic void make_flit();
    for (int w = 0; w < 8 * FLIT_BYTES / 32; w++) flit[32*w+:32] = rng.next();
    flit[7:6] = 2'b00;
    flit[HDR_DLP_FLAG_BIT] = 1'b0;
    if (bad_bits[SIDE][STACK] > 0) begin
      flit[7:6] = 2'(1 + rng.below(3));
      bad_bits[SIDE][STACK]--;
    end
    if (!pl_nio_req && rng.percent(marker_rate[SIDE][STACK])) begin
      flit[HDR_DLP_FLAG_BIT] = 1'b1;
      flit[8*DLP_BYTE+MARKER_BIT] = 1'b1;
    end
    serial = sent_flit[SIDE][STACK].size();
    flit[8*ID_SERIAL_BYTE+:32] = serial;
    flit[8*ID_SESSION_BYTE+:32] = session[SIDE][STACK];
    flit[8*ID_INDEX_BYTE+:32] = session_flits[SIDE][STACK];
    flit[8*ID_TAG_BYTE+:8] = ID_TAG | 8'(2 * SIDE + STACK);
    sent_flit[SIDE][STACK].push_back(flit);
    sent_session[SIDE][STACK].push_back(session[SIDE][STACK]);
    sent_index[SIDE][STACK].push_back(session_flits[SIDE][STACK]);
    sent_beat0_cycle[SIDE][STACK].push_back(0);
    sent_beat1_cycle[SIDE][STACK].push_back(0);
    have_flit = 1'b1;
  endfunction

  // flits
  always @(posedge clk) begin
    if (rng == null) rng = new(longint'(seed) * 1000 + 300 + 10 * SIDE + STACK);
    if (!rst_n) clear_end_counts_stack();

    if (!rst_n || state inside {LINK_RESET, LINK_ERROR}) begin
      if (up && beat_one && rst_n) port_partial[SIDE][STACK]++;
      up = 1'b0;
      stack_up[SIDE][STACK] = 1'b0;
      beat_one = 1'b0;
      have_flit = 1'b0;
      // a beat offered in Reset must not transfer
      lp_valid <= offer_in_reset[SIDE][STACK];
      if (offer_in_reset[SIDE][STACK]) lp_data <= {BEAT_W{1'b1}};
    end else begin
      bit hold;
      if (!up && state == LINK_ACTIVE) begin
        up = 1'b1;
        stack_up[SIDE][STACK] = 1'b1;
        session[SIDE][STACK]++;
        session_flits[SIDE][STACK] = 0;
        active_entries[SIDE][STACK]++;
        if (trace) $display("cycle %0d: %s session %0d begins", cycle, stream_name(SIDE, STACK),
                            session[SIDE][STACK]);
      end
      hold = lp_valid && !pl_trdy && have_flit;
      if (up && lp_valid && pl_trdy) begin
        if (!beat_one) begin
          beat_one = 1'b1;
          sent_beat0_cycle[SIDE][STACK][serial] = cycle;
          port_begun[SIDE][STACK]++;
          if (flit[7:6] != 2'b00) port_bits[SIDE][STACK]++;
        end else begin
          beat_one = 1'b0;
          have_flit = 1'b0;
          sent_beat1_cycle[SIDE][STACK][serial] = cycle;
          port_done[SIDE][STACK]++;
          session_flits[SIDE][STACK]++;
          if (send_left[SIDE][STACK] > 0) send_left[SIDE][STACK]--;
        end
      end

      if (!hold) begin
        lp_valid <= 1'b0;
        if (beat_one) begin
          if (!hold_beat1[SIDE][STACK] && !rng.percent(beat_gap[SIDE][STACK])) begin
            lp_valid <= 1'b1;
            lp_data  <= flit[2*BEAT_W-1:BEAT_W];
          end
        end else if (up && flits_on[SIDE][STACK] && send_left[SIDE][STACK] != 0) begin
          if (!have_flit && !rng.percent(flit_gap[SIDE][STACK])) make_flit();
          if (have_flit) begin
            lp_valid <= 1'b1;
            lp_data  <= flit[BEAT_W-1:0];
          end
        end
      end
    end
  end

  function automatic void clear_end_counts_stack();
    port_begun[SIDE][STACK] = 0;
    port_done[SIDE][STACK] = 0;
    port_partial[SIDE][STACK] = 0;
    port_bits[SIDE][STACK] = 0;
    port_dllps[SIDE][STACK] = 0;
    port_dllp_partial[SIDE][STACK] = 0;
    port_dllp_boundary[SIDE][STACK] = 0;
    port_malformed[SIDE][STACK] = 0;
    port_unmapped[SIDE][STACK] = 0;
    port_ofc_change[SIDE][STACK] = 0;
  endfunction

  function automatic void make_dllp();
    logic [7:0] code;
    dllp_raw = 1'b0;
    dllp_toggle = 1'b0;
    if (dllp_script[SIDE][STACK].size() > 0) begin
      dllp_item_t item = dllp_script[SIDE][STACK].pop_front();
      dllp_raw = item.raw;
      dllp_is_ofc = item.ofc;
      dllp_toggle = item.toggle && DLLP_BEATS > 1;
      code = item.value[7:0];
      if (item.raw) dllp_word = item.value;
    end else if (fixed_code[SIDE][STACK] >= 0) begin
      code = 8'(fixed_code[SIDE][STACK]);
      dllp_is_ofc = ofc_alternate[SIDE][STACK] ? next_ofc : dllp_rng.percent(ofc_rate[SIDE][STACK]);
      next_ofc = !next_ofc;
    end else if (dllp_rng.percent(other_rate[SIDE][STACK])) begin
      code = OTHER_CODE + 8'(dllp_rng.below(2));
      dllp_is_ofc = 1'b0;
    end else begin
      code = FC_CODE[dllp_rng.below(3)] | 8'(dllp_rng.below(2));
      dllp_is_ofc = dllp_rng.percent(ofc_rate[SIDE][STACK]);
    end
    dllp_serial = -1;
    if (!dllp_raw) begin
      int mapped;
      int slot = -1;
      dllp_serial = dllp_value[SIDE][STACK].size();
      dllp_word = {1'b0, 1'(STACK), DLLP_SERIAL_W'(dllp_serial), code};
      mapped = ptm_arb_ref_map_tx(map_model[SIDE], STACK, int'(dllp_is_ofc), int'(code));
      if (mapped >= 0) begin
        slot = ptm_ref_classify(model[SIDE], mapped & 'hFF, int'(dllp_is_ofc));
        slot = slot < 0 ? -1 : slot & 'hF;
      end
      dllp_value[SIDE][STACK].push_back(dllp_word);
      dllp_ofc[SIDE][STACK].push_back(dllp_is_ofc);
      dllp_mapped[SIDE][STACK].push_back(dllp_toggle ? -1 : mapped);
      dllp_slot[SIDE][STACK].push_back(slot);
      dllp_session[SIDE][STACK].push_back(session[SIDE][STACK]);
      dllp_accepted[SIDE][STACK].push_back(1'b0);
      dllp_last_beat[SIDE][STACK].push_back(0);
    end
  endfunction

  function automatic void dllp_done();
    port_dllps[SIDE][STACK]++;
    completed = '{
        valid: 1'b1,
        raw: dllp_raw,
        toggle: dllp_toggle,
        ofc: dllp_is_ofc,
        word: dllp_word,
        serial: dllp_serial,
        last_beat: cycle
    };
  endfunction

  // The reference decides what the arbiter must do with the DLLP, in the order of its checks.
  function automatic void dllp_accept();
    if (completed.toggle) port_ofc_change[SIDE][STACK]++;
    else if (completed.word == '0 || (completed.ofc && completed.word[31]))
      port_malformed[SIDE][STACK]++;
    else if (completed.raw) begin
      int mapped = ptm_arb_ref_map_tx(map_model[SIDE], STACK, int'(completed.ofc),
                                      int'(completed.word[7:0]));
      if (mapped < 0) port_unmapped[SIDE][STACK]++;
      else begin
        raw_expected[SIDE].push_back({completed.word[31:8], 8'(mapped)});
        raw_expected_ofc[SIDE].push_back(completed.ofc);
        raw_expected_stack[SIDE].push_back(STACK);
      end
    end else begin
      int slot = dllp_slot[SIDE][STACK][completed.serial];
      dllp_accepted[SIDE][STACK][completed.serial] = 1'b1;
      dllp_last_beat[SIDE][STACK][completed.serial] = completed.last_beat;
      if (dllp_mapped[SIDE][STACK][completed.serial] < 0) port_unmapped[SIDE][STACK]++;
      else if (slot >= 0) dllp_newest_slot[SIDE][STACK][slot] = completed.serial;
    end
  endfunction

  // DLLPs, byte 0 first, no backpressure
  always @(posedge clk) begin
    if (dllp_rng == null) dllp_rng = new(longint'(seed) * 1000 + 350 + 10 * SIDE + STACK);
    if (!rst_n || !(state inside {LINK_ACTIVE, LINK_RETRAIN})) begin
      if (dllp_beat > 0 && rst_n) port_dllp_partial[SIDE][STACK]++;
      // The stack showed Reset in the cycle before the accept edge, so the arbiter drops the
      // DLLP into CNT_DLLP_FLUSH alone. One accepted an edge earlier, as the stack left Active,
      // was counted in CNT_DLLP_IN and is flushed from the queue.
      if (completed.valid && rst_n) port_dllp_boundary[SIDE][STACK]++;
      completed.valid = 1'b0;
      lp_dllp_valid <= offer_in_reset[SIDE][STACK];
      lp_dllp <= {DLLP_W{1'b1}};
      lp_dllp_ofc <= 1'b0;
      dllp_beat = 0;
    end else begin
      if (completed.valid) dllp_accept();
      completed.valid = 1'b0;
      if (lp_dllp_valid) begin
        dllp_beat++;
        if (dllp_beat == DLLP_BEATS) begin
          dllp_done();
          dllp_beat = 0;
        end
      end

      lp_dllp_valid <= 1'b0;
      if (dllp_beat > 0) begin
        if (!hold_dllp_beat1[SIDE][STACK] && !dllp_rng.percent(dllp_gap[SIDE][STACK])) begin
          lp_dllp_valid <= 1'b1;
          lp_dllp <= dllp_word[dllp_beat*DLLP_W+:DLLP_W];
          lp_dllp_ofc <= dllp_toggle ? !dllp_is_ofc : dllp_is_ofc;
        end
      end else if (state == LINK_ACTIVE &&
                   (dllp_script[SIDE][STACK].size() > 0 ||
                    (dllps_on[SIDE][STACK] && cycle - last_dllp_start >= dllp_period[SIDE][STACK])))
      begin
        make_dllp();
        last_dllp_start = cycle;
        lp_dllp_valid <= 1'b1;
        lp_dllp <= dllp_word[0+:DLLP_W];
        lp_dllp_ofc <= dllp_is_ofc;
      end
    end
  end

endmodule
