// Protocol-layer transmitter of one side: flits on lp_data and DLLPs on lp_dllp
module ptm_tb_fdi_driver
  import ptm_pkg::*;
  import ptm_tb_pkg::*;
#(
    parameter int SIDE   = 0,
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
  int epoch = -1;
  flit_t flit;
  bit have_flit;
  bit link_up;
  bit mode;
  bit flit_marker;
  bit beat_one;
  bit offer_in_reset;
  longint accept0;
  int unsigned dllp_count[SLOTS];

  logic [31:0] dllp_value;
  bit dllp_is_ofc;
  bit dllp_toggle;
  int dllp_slot;
  int dllp_beat;
  longint last_dllp_start;

  initial begin
    lp_valid = 1'b0;
    lp_data = '0;
    lp_dllp_valid = 1'b0;
    lp_dllp = '0;
    lp_dllp_ofc = 1'b0;
  end

  function automatic flit_t make_flit(output bit marker);
    flit_t bytes;
    for (int w = 0; w < 8 * FLIT_BYTES / 32; w++) bytes[32*w+:32] = rng.next();
    marker = 1'b0;
    bytes[HDR_DLP_FLAG_BIT] = 1'b0;
    if (!mode) begin
      if (!pl_nio_req && rng.percent(marker_pct[SIDE])) begin
        bytes[HDR_DLP_FLAG_BIT] = 1'b1;
        bytes[8*DLP_BYTE+MARKER_BIT] = 1'b1;
        marker = 1'b1;
      end else if (bad_flags[SIDE] > 0) begin
        bytes[HDR_DLP_FLAG_BIT] = 1'b1;
        bytes[8*DLP_BYTE+MARKER_BIT] = 1'b0;
        marker = 1'b1;
        bad_flags[SIDE]--;
      end
    end else begin
      marker = !pl_nio_req && rng.percent(marker_pct[SIDE]);
      bytes[8*LO_MARKER_BYTE+MARKER_BIT] = marker;
      if (bad_flags[SIDE] > 0) begin
        bytes[HDR_DLP_FLAG_BIT] = 1'b1;
        bad_flags[SIDE]--;
      end
    end
    return bytes;
  endfunction

  // flits
  always @(posedge clk) begin
    if (epoch != traffic_epoch) begin
      rng = new(longint'(seed) * 1000 + 101 + SIDE);
      epoch = traffic_epoch;
    end

    if (!rst_n || state inside {LINK_RESET, LINK_ERROR}) link_up = 1'b0;
    else if (!link_up && state == LINK_ACTIVE) begin
      link_up = 1'b1;
      mode = mode_programmed[SIDE];
    end

    if (!rst_n || !(state inside {LINK_ACTIVE, LINK_RETRAIN})) begin
      lp_valid <= 1'b0;
      beat_one = 1'b0;
      fdi_accept0[SIDE].delete();
      fdi_accept1[SIDE].delete();
      // beat 0 may wait through link Reset, to transfer in the first cycle of Active
      if (rst_n && offer_in_reset && traffic_on[SIDE] && flits_left[SIDE] != 0) begin
        if (!have_flit) begin
          mode = mode_programmed[SIDE];
          flit = make_flit(flit_marker);
          have_flit = 1'b1;
        end
        lp_valid <= 1'b1;
        lp_data  <= flit[BEAT_W-1:0];
      end else begin
        have_flit = 1'b0;
      end
    end else begin
      bit hold;
      hold = lp_valid && !pl_trdy;
      if (lp_valid && pl_trdy) begin
        if (!beat_one) begin
          accept0 = cycle;
          beat_one = 1'b1;
        end else begin
          int index;
          index = ptm_ref_tx_flit(model[SIDE], flit, int'(flit_marker));
          ptm_ref_log_fdi_flit(model[SIDE], flit, cycle);
          if (index < 0) tb_error(ptm_ref_message(model[SIDE]));
          else begin
            fdi_accept0[SIDE][index] = accept0;
            fdi_accept1[SIDE][index] = cycle;
          end
          beat_one = 1'b0;
          have_flit = 1'b0;
          if (flits_left[SIDE] > 0) flits_left[SIDE]--;
        end
      end

      if (!hold) begin
        lp_valid <= 1'b0;
        if (beat_one) begin
          if (!rng.percent(beat_gap_pct[SIDE]) && !beat1_hold[SIDE]) begin
            lp_valid <= 1'b1;
            lp_data  <= flit[2*BEAT_W-1:BEAT_W];
          end
        end else if (traffic_on[SIDE] && flits_left[SIDE] != 0) begin
          if (!have_flit && !rng.percent(flit_gap_pct[SIDE])) begin
            flit = make_flit(flit_marker);
            have_flit = 1'b1;
          end
          if (have_flit) begin
            lp_valid <= 1'b1;
            lp_data  <= flit[BEAT_W-1:0];
          end
        end
      end
    end
  end

  function automatic void make_dllp();
    int choice = rng.below(100);
    int vc = rng.below(4);
    int kind = rng.below(3);
    logic [7:0] code;
    dllp_is_ofc = 1'b0;
    if (choice < other_dllp_pct[SIDE]) begin
      code = OTHER_CODE + 8'(rng.below(4));
      if (ofc_other[SIDE]) dllp_is_ofc = rng.percent(ofc_pct[SIDE]);
    end else begin
      code = FC_CODE[kind] | 8'(vc);
      dllp_is_ofc = rng.percent(ofc_pct[SIDE]);
    end
    if (dllp_slot_only[SIDE] >= 0) begin
      code = FC_CODE[dllp_slot_only[SIDE]/4] | 8'(dllp_slot_only[SIDE] % 4);
    end
    dllp_slot = ptm_ref_classify(model[SIDE], int'(code), int'(dllp_is_ofc));
    dllp_slot = dllp_slot < 0 ? -1 : dllp_slot & 32'hF;
    if (dllp_slot >= 0) dllp_count[dllp_slot]++;
    dllp_value = {1'b0, 23'(dllp_count[dllp_slot < 0 ? 0 : dllp_slot]), code};

    // bad input on request: 1 unclassified, 2 all zero, 3 Optimized_Update_FC with bit 31
    case (dllp_bad[SIDE])
      1: begin
        dllp_value[7:0] = 8'h01;
        dllp_slot = -1;
      end
      2: begin
        dllp_value = '0;
        dllp_slot = -1;
      end
      3: begin
        dllp_value[31] = 1'b1;
        dllp_is_ofc = 1'b1;
        dllp_slot = -1;
      end
      default: ;
    endcase
    if (dllp_bad[SIDE] != 0) dllp_bad[SIDE] = 0;
    dllp_toggle = ofc_toggle[SIDE] && DLLP_BEATS > 1;
    ofc_toggle[SIDE] = 1'b0;
  endfunction

  // DLLPs, byte 0 first, no backpressure
  always @(posedge clk) begin
    if (!rst_n || !(state inside {LINK_ACTIVE, LINK_RETRAIN}) || rng == null) begin
      lp_dllp_valid <= 1'b0;
      dllp_beat = 0;
    end else begin
      if (lp_dllp_valid) begin
        dllp_beat++;
        if (dllp_beat == DLLP_BEATS) begin
          if (dllp_slot < 0 || dllp_toggle) dllp_rejected[SIDE]++;
          if (dllp_slot >= 0 && !dllp_toggle) begin
            int entry;
            ptm_ref_set_cycle(model[SIDE], cycle);
            if (dllp_is_ofc) entry = ptm_ref_tx_ofc(model[SIDE], dllp_slot, dllp_value);
            else entry = ptm_ref_tx_dllp(model[SIDE], dllp_slot, dllp_value);
            if (entry < 0) tb_error(ptm_ref_message(model[SIDE]));
          end
          dllp_beat = 0;
        end
      end

      lp_dllp_valid <= 1'b0;
      if (dllp_beat > 0) begin
        if (!rng.percent(dllp_gap_pct[SIDE]) && !dllp_beat1_hold[SIDE]) begin
          lp_dllp_valid <= 1'b1;
          lp_dllp <= dllp_value[dllp_beat*DLLP_W+:DLLP_W];
          lp_dllp_ofc <= dllp_toggle ? !dllp_is_ofc : dllp_is_ofc;
        end
      end else if (directed_dllp_pending[SIDE]) begin
        // a value chosen by the test
        dllp_value = directed_dllp[SIDE];
        dllp_is_ofc = 1'b0;
        dllp_toggle = 1'b0;
        dllp_slot = ptm_ref_classify(model[SIDE], int'(dllp_value[7:0]), 0);
        dllp_slot = dllp_slot < 0 ? -1 : dllp_slot & 32'hF;
        directed_dllp_pending[SIDE] = 1'b0;
        last_dllp_start = cycle;
        lp_dllp_valid <= 1'b1;
        lp_dllp <= dllp_value[0+:DLLP_W];
        lp_dllp_ofc <= 1'b0;
      end else if (dllp_on[SIDE] && cycle - last_dllp_start >= dllp_interval[SIDE]) begin
        make_dllp();
        last_dllp_start = cycle;
        lp_dllp_valid <= 1'b1;
        lp_dllp <= dllp_value[0+:DLLP_W];
        lp_dllp_ofc <= dllp_is_ofc;
      end
    end
  end

endmodule
