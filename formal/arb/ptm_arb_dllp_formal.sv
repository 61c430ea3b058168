// Proof harness for the arbiter's DLLP transmit path at 16-bit beats
module ptm_arb_dllp_formal
  import ptm_pkg::*;
  import ptm_arb_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic clk,

    // free inputs, constrained below
    input logic [         1:0]      ad_state_choice,
    input logic [  STACKS-1:0]      active_choice,
    input logic [  STACKS-1:0]      lp_dllp_valid,
    input logic [  STACKS-1:0]      lp_dllp_ofc,
    input logic [  STACKS-1:0][1:0] key_bits,
    input logic [  STACKS-1:0]      top_bit,
    input logic [MAP_ROWS-1:0][9:0] row_choice,
    input logic                     track_stack_choice,
    input logic                     choose
);

  localparam int BEATS = DLLP_BITS / DLLP_W;

  // Each beat carries two key bits at the bottom of its bytes and the bit at its top, so
  // byte 0 and bit 31 are free. Bits 8 and 9 of every beat of a DLLP of the tracked stack mark
  // it as older than the chosen DLLP or as the chosen DLLP itself.
  localparam int OLDER_BIT = 8;
  localparam int CHOSEN_BIT = 9;

  // reset in the first cycle, then free
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  //--------------------------------------------------------------------------
  // Environment
  //--------------------------------------------------------------------------

  ptm_link_e ad_state;
  logic link_down;
  assign ad_state  = ptm_link_e'(ad_state_choice);
  assign link_down = ad_state == LINK_RESET || ad_state == LINK_ERROR;

  // control's view, as in the flit harness
  ptm_link_e link_state;
  logic link_down_q;
  logic [STACKS-1:0] active;
  logic [STACKS-1:0] active_next;
  logic [STACKS-1:0] flush;

  assign active_next = link_down ? '0 : active_choice;

  always_ff @(posedge clk) begin
    if (init) begin
      link_state  <= LINK_RESET;
      link_down_q <= 1'b1;
      active      <= '0;
      flush       <= '0;
    end else begin
      link_state  <= ad_state;
      link_down_q <= link_down;
      active      <= active_next;
      flush       <= (active & ~active_next) | {STACKS{link_down && !link_down_q}};
    end
  end

  // Map rows chosen once. Match, mask and XOR value act on the two key bits, and every other
  // field is free.
  ptm_map_row_t rows[MAP_ROWS];

  always_ff @(posedge clk) begin
    if (init) begin
      for (int i = 0; i < MAP_ROWS; i++) begin
        rows[i] <= '0;
        rows[i].valid <= row_choice[i][0];
        rows[i].stack_id <= row_choice[i][1];
        rows[i].ofc <= row_choice[i][2];
        rows[i].replace <= row_choice[i][3];
        rows[i].match[1:0] <= row_choice[i][5:4];
        rows[i].mask[1:0] <= row_choice[i][7:6];
        rows[i].xor_value[1:0] <= row_choice[i][9:8];
      end
    end
  end

  ptm_arb_cfg_if cfg ();
  ptm_arb_event_if events ();

  always_comb begin
    cfg.link_state = link_state;
    cfg.active = active;
    cfg.flush = flush;
    cfg.weight[0] = WEIGHT_RESET;
    cfg.weight[1] = WEIGHT_RESET;
    cfg.map_row = rows;
  end

  // Stacks. The harness frames each stack's beats as the specification does, and marks every
  // DLLP of the tracked stack by its first beat, before or at the one chosen freely.
  logic [STACKS-1:0] live;
  logic [STACKS-1:0] taken;
  logic [STACKS-1:0] first_beat;
  logic [1:0] in_beat[STACKS];
  logic track_stack;
  logic chosen;
  logic chosen_now;
  logic older;
  logic [STACKS-1:0] dllp_older;
  logic [STACKS-1:0] dllp_chosen;
  logic [DLLP_W-1:0] lp_dllp[STACKS];

  assign chosen_now = choose && !chosen && first_beat[track_stack] && taken[track_stack];

  for (genvar s = 0; s < STACKS; s++) begin : g_stack
    assign live[s] = active[s] && (link_state == LINK_ACTIVE || link_state == LINK_RETRAIN);
    assign taken[s] = lp_dllp_valid[s] && live[s];
    assign first_beat[s] = in_beat[s] == '0;

    always_ff @(posedge clk) begin
      if (init || flush[s] || !live[s]) in_beat[s] <= 0;
      else if (taken[s]) in_beat[s] <= (in_beat[s] == 2'(BEATS - 1)) ? '0 : in_beat[s] + 1'b1;
      if (taken[s] && first_beat[s]) begin
        dllp_older[s]  <= 1'(s) == track_stack && !chosen && !chosen_now;
        dllp_chosen[s] <= 1'(s) == track_stack && chosen_now;
      end
    end

    always_comb begin
      lp_dllp[s] = '0;
      lp_dllp[s][1:0] = key_bits[s];
      lp_dllp[s][DLLP_W-1] = top_bit[s];
      if (first_beat[s]) begin
        lp_dllp[s][OLDER_BIT]  = 1'(s) == track_stack && !chosen && !chosen_now;
        lp_dllp[s][CHOSEN_BIT] = 1'(s) == track_stack && chosen_now;
      end else begin
        lp_dllp[s][OLDER_BIT]  = dllp_older[s];
        lp_dllp[s][CHOSEN_BIT] = dllp_chosen[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      track_stack <= track_stack_choice;
      chosen <= 1'b0;
    end else if (chosen_now) begin
      chosen <= 1'b1;
    end
  end

  //--------------------------------------------------------------------------
  // Unit
  //--------------------------------------------------------------------------

  logic ad_lp_dllp_valid;
  logic [DLLP_W-1:0] ad_lp_dllp;
  logic ad_lp_dllp_ofc;

  ptm_arb_dllp_tx #(
      .DLLP_W(DLLP_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg.unit),
      .ev              (events.dllp_tx_src),
      .lp_dllp_valid   (lp_dllp_valid),
      .lp_dllp         (lp_dllp),
      .lp_dllp_ofc     (lp_dllp_ofc),
      .ad_pl_state_sts (ad_state_choice),
      .ad_lp_dllp_valid(ad_lp_dllp_valid),
      .ad_lp_dllp      (ad_lp_dllp),
      .ad_lp_dllp_ofc  (ad_lp_dllp_ofc)
  );

  //--------------------------------------------------------------------------
  // The adapter port
  //--------------------------------------------------------------------------

  // out_beat counts the beats of each run on ad_lp_dllp, so a DLLP ends at beat BEATS - 1.
  logic [1:0] out_beat;
  logic last_q;
  logic out_last;
  logic run_cut;
  logic sent_chosen;
  logic [1:0] first_marks;
  logic first_ofc;

  assign out_last = ad_lp_dllp_valid && out_beat == 2'(BEATS - 1);

  always_ff @(posedge clk) begin
    if (init) begin
      out_beat <= '0;
      last_q <= 1'b0;
      run_cut <= 1'b1;
      sent_chosen <= 1'b0;
    end else begin
      if (!ad_lp_dllp_valid || out_last) out_beat <= '0;
      else out_beat <= out_beat + 1'b1;
      last_q  <= out_last;
      run_cut <= !ad_lp_dllp_valid || out_last || link_down;
      if (out_last && ad_lp_dllp[CHOSEN_BIT]) sent_chosen <= 1'b1;
    end
    if (ad_lp_dllp_valid && out_beat == '0) begin
      first_marks <= ad_lp_dllp[CHOSEN_BIT:OLDER_BIT];
      first_ofc   <= ad_lp_dllp_ofc;
    end
  end

  //--------------------------------------------------------------------------
  // Properties
  //--------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a DLLP leaves in consecutive beats from one queue entry
      if (!run_cut) assert (ad_lp_dllp_valid);
      if (ad_lp_dllp_valid && out_beat != '0)
        assert (ad_lp_dllp[CHOSEN_BIT:OLDER_BIT] == first_marks && ad_lp_dllp_ofc == first_ofc);

      // once the chosen DLLP has left, nothing its stack sent before it leaves, and it
      // does not leave again
      if (out_last && sent_chosen) assert (!ad_lp_dllp[OLDER_BIT] && !ad_lp_dllp[CHOSEN_BIT]);
    end
  end

  // reachability of the interesting cases
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a replacement, a full queue, DLLPs back to back, the chosen one leaving, a deep flush
      cover (events.dllp_tx.replaced[track_stack] && chosen);
      cover (events.dllp_tx.full != '0);
      cover (last_q && ad_lp_dllp_valid && out_beat == '0);
      cover (out_last && ad_lp_dllp[CHOSEN_BIT]);
      cover (events.dllp_tx.flush_0 >= 3'd3);
    end
  end

endmodule
