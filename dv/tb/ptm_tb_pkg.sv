// Testbench settings, shared results and the reference model calls
package ptm_tb_pkg;
  import ptm_pkg::*;

  typedef bit [8*FLIT_BYTES-1:0] flit_t;
  typedef bit [BEAT_W-1:0] beat_t;

  localparam int SIDE_A = 0;
  localparam int SIDE_B = 1;
  localparam int SIDE_BOTH = 2;

  // DLLP byte 0: Update_FC P, NP and Cpl with the VC in bits 2:0, and four plain types
  localparam logic [7:0] FC_CODE[3] = '{8'h80, 8'hA0, 8'hE0};
  localparam logic [7:0] OTHER_CODE = 8'h20;

  // reference model
  import "DPI-C" function chandle ptm_ref_new(input string name);
  import "DPI-C" function void ptm_ref_set_mode(input chandle handle, input int mode_lo);
  import "DPI-C" function void ptm_ref_set_row(input chandle handle, input int row,
                                              input int unsigned word);
  import "DPI-C" function int ptm_ref_classify(input chandle handle, input int byte0,
                                              input int ofc);
  import "DPI-C" function void ptm_ref_tx_link_up(input chandle handle, input int session);
  import "DPI-C" function int ptm_ref_rx_link_up(input chandle handle, input int session);
  import "DPI-C" function int ptm_ref_tx_flit(input chandle handle, input flit_t bytes,
                                             input int marker);
  import "DPI-C" function int ptm_ref_tx_dllp(input chandle handle, input int slot,
                                             input int unsigned dllp);
  import "DPI-C" function int ptm_ref_tx_ofc(input chandle handle, input int slot,
                                            input int unsigned dllp);
  import "DPI-C" function void ptm_ref_set_cycle(input chandle handle, input longint cycle);
  import "DPI-C" function void ptm_ref_row_write(input chandle handle, input int row,
                                                input int unsigned data, input int strobe,
                                                input longint at_edge);
  import "DPI-C" function void ptm_ref_rows_reset(input chandle handle, input longint at_edge);
  import "DPI-C" function void ptm_ref_store_accept(input chandle handle, input int unsigned value,
                                                   input int ofc, input int ofc_changed,
                                                   input longint accept_edge);
  import "DPI-C" function void ptm_ref_store_flush(input chandle handle, input longint at_edge);
  import "DPI-C" function longint ptm_ref_store_count(input chandle handle, input int which);
  import "DPI-C" function int ptm_ref_wire_flit(input chandle handle, input flit_t flit,
                                               input longint start_cycle, output int index);
  import "DPI-C" function int ptm_ref_arrived(input chandle handle, input flit_t flit);
  import "DPI-C" function int ptm_ref_rx_flit(input chandle handle, input flit_t bytes,
                                             output flit_t out);
  import "DPI-C" function int ptm_ref_rx_dllp(input chandle handle, input int unsigned dllp,
                                             input int ofc);
  import "DPI-C" function int ptm_ref_final(input chandle handle, input int strict_dllp);
  import "DPI-C" function int ptm_ref_late_dllps(input chandle handle);
  import "DPI-C" function string ptm_ref_message(input chandle handle);
  import "DPI-C" function longint ptm_ref_stat(input chandle handle, input int which);
  import "DPI-C" function longint ptm_ref_latency_bin(input chandle handle, input int bin);
  import "DPI-C" function int unsigned ptm_ref_crc(input flit_t flit, input int length);
  import "DPI-C" function int ptm_ref_crc_ok(input flit_t flit);
  import "DPI-C" function int ptm_ref_crc_selftest(input int seed);
  import "DPI-C" function int ptm_ref_rx_counter(input int which);
  import "DPI-C" function void ptm_ref_rx_reset(input chandle handle, input longint cycle);
  import "DPI-C" function void ptm_ref_rx_state(input chandle handle, input int state,
                                               input longint cycle);
  import "DPI-C" function int ptm_ref_rx_arrived(input chandle handle, input flit_t flit,
                                                input longint cycle);
  import "DPI-C" function void ptm_ref_rx_nak_flit(input chandle handle, input int done,
                                                  input longint cycle, input int unloaded);
  import "DPI-C" function void ptm_ref_rx_nak_retry(input chandle handle, input int period);
  import "DPI-C" function void ptm_ref_rx_clear(input chandle handle, input int counter,
                                               input longint cycle);
  import "DPI-C" function longint ptm_ref_rx_expected(input chandle handle, input int which,
                                                     input longint read_cycle, input int bound);
  import "DPI-C" function longint ptm_ref_rx_nak(input chandle handle, input int which);
  import "DPI-C" function void ptm_ref_pair(input chandle first, input chandle second);
  import "DPI-C" function void ptm_ref_log_write(input chandle handle, input longint at_edge);
  import "DPI-C" function void ptm_ref_log_fdi_flit(input chandle handle, input flit_t flit,
                                                   input longint cycle);
  import "DPI-C" function void ptm_ref_log_replay(input chandle handle, input int timeout,
                                                 input int first_seq, input longint commit,
                                                 input int unloaded);
  import "DPI-C" function void ptm_ref_log_retrain(input chandle handle,
                                                  input longint request_edge);
  import "DPI-C" function int ptm_ref_log_check(input chandle handle, input int unsigned value,
                                               input longint setup);

  // register header
  import "DPI-C" ptm_ref_dcls = function int PTM_DCLS(input int n);
  import "DPI-C" ptm_ref_cnt = function int PTM_CNT(input int n);
  import "DPI-C" ptm_ref_dcls_row = function int unsigned PTM_DCLS_ROW(
      input int match, input int mask, input int slot, input int replace);

  // model figures, as numbered in ptm_ref.h
  localparam int STAT_TX_FLITS = 0;
  localparam int STAT_WIRE_NEW = 1;
  localparam int STAT_WIRE_REPLAY = 2;
  localparam int STAT_WIRE_NOP = 3;
  localparam int STAT_REPLAYS = 4;
  localparam int STAT_DELIVERED = 5;
  localparam int STAT_DLLP_OFFERED = 6;
  localparam int STAT_DLLP_WIRE = 7;
  localparam int STAT_DLLP_ARRIVED = 8;
  localparam int STAT_DLLP_DELIVERED = 9;
  localparam int STAT_MARKERS_TX = 10;
  localparam int STAT_MARKERS_RX = 11;
  localparam int STAT_PENDING = 12;
  localparam int STAT_REPLAYING = 13;
  localparam int STAT_RX_NEXT = 14;
  localparam int STAT_RX_ACCEPTED = 15;
  localparam int STAT_RX_NEXT_BEAT1 = 16;
  localparam int LATENCY_BINS = 8;

  // receive decisions, as numbered in ptm_ref.h
  localparam int RX_DECISIONS = 11;
  localparam int RX_NAK_RETRY = 10;
  localparam int NAK_WIRE = 0;
  localparam int NAK_ALLOWANCE = 1;
  localparam int NAK_LAST_EVENT = 2;
  localparam int NAK_WITHDRAWN = 3;

  localparam int WIRE_NEW = 0;
  localparam int WIRE_REPLAY_START = 1;
  localparam int WIRE_REPLAY = 2;
  localparam int WIRE_NOP = 3;

  // channel faults aimed at one flit
  typedef enum int {
    HIT_NONE,
    HIT_ANY,
    HIT_PAYLOAD,
    HIT_NOP,
    HIT_NAK,
    HIT_AFTER_MARKER,
    HIT_ZERO_DLP,
    HIT_REPLAY_AT
  } hit_e;

  typedef enum int {
    FAULT_CORRUPT,
    FAULT_SEQ_AHEAD,
    FAULT_KIND_RSVD,
    FAULT_NAK_RETIRED,
    FAULT_ACK_AHEAD,
    FAULT_FLAG_ZERO,
    FAULT_DLP_UNCLASSIFIED,
    FAULT_DLP_MARKER,
    FAULT_SEQ_SKIP,
    FAULT_NAK_SET
  } fault_e;

  // run settings
  int seed = 1;
  int rtt = 100;
  int ber_ppm = 0;
  bit ber_given;
  int mode_lo = 0;
  bit mode_programmed[2];
  bit mode_active[2];
  longint cycle = 0;
  int errors = 0;
  bit trace;
  int max_errors = 20;

  // per side: protocol-layer traffic, restarted from the seed when traffic_epoch changes
  int traffic_epoch;
  bit traffic_on[2];
  int flits_left[2];
  int flit_gap_pct[2];
  int beat_gap_pct[2];
  int marker_pct[2];
  int bad_flags[2];
  bit dllp_on[2];
  int dllp_interval[2];
  int dllp_gap_pct[2];
  int ofc_pct[2];
  int other_dllp_pct[2];
  int dllp_slot_only[2];
  int dllp_bad[2];
  bit ofc_toggle[2];
  bit ofc_other[2];
  bit beat1_hold[2];
  bit dllp_beat1_hold[2];
  bit directed_dllp_pending[2];
  logic [31:0] directed_dllp[2];

  // per side: physical layer
  int stall_pct[2];
  bit stall_hold[2];
  bit stall_after_beat0[2];
  bit force_retrain;
  bit force_link_error;
  bit force_phy_reset;
  int train_cycles = 16;
  int retrain_cycles = -1;
  int sts_delay[2];  // set by the link model from its skew

  // per direction (index = transmitting side): channel faults
  hit_e hit_kind[2];
  fault_e hit_fault[2];
  int hit_count[2];
  int hit_skip[2];
  int hit_position[2];
  bit blackout[2];
  int corrupted[2];
  int rewritten[2];

  // shared results
  int phy_session;
  int phy_retrains;
  chandle model[2];  // index = transmitting side
  int replays[2];
  int replays_nak[2];
  int replays_timeout[2];
  int replays_retrain[2];
  longint fdi_accept0[2][int];
  longint fdi_accept1[2][int];
  longint tx_latency_min[2];
  longint tx_latency_max[2];
  longint rx_latency_min[2];
  longint rx_latency_max[2];
  int tx_latency_samples[2];
  int rx_latency_samples[2];
  int wire_new[2];
  longint wire_new_first[2];
  longint wire_new_last[2];
  int delivered[2];
  longint delivered_first[2];
  longint delivered_last[2];
  int dllp_checked[2];
  int naks_in_replay[2];
  int crc_bad_seen[2];
  longint crc_bad_last[2];
  int crc_good_seen[2];
  int naks_seen[2];
  int dllp_rejected[2];
  longint payload_arrival[2];
  longint nop_start[2];
  int nops_sent[2];
  longint new_start[2];
  longint nak_start[2][$];
  longint replay_started[2];
  bit error_seen[2];

  // per side, in wire order: commit edge, DLP and flag of every flit that left RDI, and the
  // start cycle of every replay with its cause (0 Nak, 1 timeout, 2 retrain)
  longint wire_commit[2][$];
  logic [32:0] wire_dlp[2][$];
  longint replay_start_list[2][$];
  int replay_cause_list[2][$];

  // per side: the edge that sampled beat 1 of every CRC-good Nak flit on rdi_pl_data
  longint nak_arrival[2][$];

  // per side, while good_arrival_on: the same edge for every CRC-good flit of any kind
  bit good_arrival_on[2];
  longint good_arrival[2][$];

  function automatic void tb_error(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= max_errors) $fatal(1, "too many errors");
  endfunction

  function automatic void clear_measurements();
    for (int side = 0; side < 2; side++) begin
      tx_latency_min[side] = 64'h7FFF_FFFF;
      tx_latency_max[side] = 0;
      rx_latency_min[side] = 64'h7FFF_FFFF;
      rx_latency_max[side] = 0;
      tx_latency_samples[side] = 0;
      rx_latency_samples[side] = 0;
      wire_new[side] = 0;
      delivered[side] = 0;
    end
  endfunction

  function automatic string side_name(int side);
    return side == SIDE_A ? "A" : "B";
  endfunction

  // small fast random source, the same in every simulator
  class ptm_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function bit percent(int chance);
      return below(100) < chance;
    endfunction

    function bit ppm(int chance);
      return below(1_000_000) < chance;
    endfunction
  endclass

  // One direction of the RDI channel: delay, random flit errors and aimed faults
  class ptm_channel;
    int tx_side;
    longint due[$];
    beat_t line[$];
    bit beat_one;
    beat_t beat0;
    bit previous_marker;
    logic [7:0] last_seq;
    int replay_position;
    ptm_rng rng;

    function new(int side);
      tx_side = side;
      rng = new(longint'(seed) * 1000 + 17 + side);
      flush();
    endfunction

    function void flush();
      due.delete();
      line.delete();
      beat_one = 1'b0;
      previous_marker = 1'b0;
      last_seq = 8'hFF;
      replay_position = -1;
    endfunction

    function flit_t error_pattern(bit beat1_only);
      flit_t mask = '0;
      int low = beat1_only ? BEAT_W : 0;
      int span = beat1_only ? BEAT_W : 2 * BEAT_W;
      if (rng.percent(60)) begin
        int flips = 1 + rng.below(3);
        repeat (flips) mask[low+rng.below(span)] ^= 1'b1;
      end else begin
        int length = 2 + rng.below(31);
        int start = low + rng.below(span - length);
        mask[start] = 1'b1;
        mask[start+length-1] = 1'b1;
        for (int i = 1; i < length - 1; i++) mask[start+i] = rng.next() >> 31;
      end
      if (mask == '0) mask[low] = 1'b1;
      return mask;
    endfunction

    function bit aimed(flit_t flit);
      logic [7:0] header = flit[7:0];
      logic [31:0] dlp = flit[8*DLP_BYTE+:32];
      case (hit_kind[tx_side])
        HIT_ANY: return 1'b1;
        HIT_PAYLOAD: return header[1:0] == KIND_PAYLOAD;
        HIT_NOP: return header[1:0] == KIND_NOP;
        HIT_NAK: return header[HDR_NAK_BIT];
        HIT_AFTER_MARKER: return previous_marker && header[1:0] == KIND_PAYLOAD;
        HIT_ZERO_DLP: return !header[HDR_DLP_FLAG_BIT] && dlp == '0;
        HIT_REPLAY_AT:
        return header[1:0] == KIND_PAYLOAD && replay_position == hit_position[tx_side];
        default: return 1'b0;
      endcase
    endfunction

    // Rewrites keep the CRC good, so they reach the receiver's sequence and DLP checks.
    function flit_t rewrite(flit_t flit, fault_e fault);
      flit_t changed = flit;
      case (fault)
        FAULT_SEQ_AHEAD: changed[8*SEQ_BYTE+:8] = flit[8*SEQ_BYTE+:8] + 8'd100;
        FAULT_SEQ_SKIP: changed[8*SEQ_BYTE+:8] = flit[8*SEQ_BYTE+:8] + 8'd1;
        FAULT_NAK_SET: changed[HDR_NAK_BIT] = 1'b1;
        FAULT_KIND_RSVD: changed[1:0] = KIND_RSVD2;
        FAULT_NAK_RETIRED: begin
          changed[HDR_NAK_BIT] = 1'b1;
          changed[8*ACK_BYTE+:8] = flit[8*ACK_BYTE+:8] - 8'd20;
        end
        FAULT_ACK_AHEAD: changed[8*ACK_BYTE+:8] = flit[8*ACK_BYTE+:8] + 8'd100;
        FAULT_FLAG_ZERO: begin
          changed[HDR_DLP_FLAG_BIT] = 1'b1;
          changed[8*DLP_BYTE+:32] = '0;
        end
        FAULT_DLP_UNCLASSIFIED: begin
          changed[HDR_DLP_FLAG_BIT] = 1'b0;
          changed[8*DLP_BYTE+:32] = 32'h0012_3401;
        end
        FAULT_DLP_MARKER: begin
          changed[HDR_DLP_FLAG_BIT] = 1'b1;
          changed[8*DLP_BYTE+:32] = 32'h8000_5a01;
        end
        default: ;
      endcase
      changed[8*CRC_BYTE+:32] = ptm_ref_crc(changed, CRC_COVER_BYTES);
      return changed;
    endfunction

    // A whole flit is judged when its beat 1 enters, while beat 0 normally still waits in the
    // line. If beat 0 has already left, only beat 1 can be corrupted and rewrites wait.
    function void push(beat_t data);
      if (!beat_one) begin
        beat0 = data;
        due.push_back(cycle + rtt / 2 - 1);
        line.push_back(data);
        beat_one = 1'b1;
      end else begin
        flit_t flit = {data, beat0};
        flit_t sent = flit;
        bit queued = line.size() > 0;
        bit marker = flit[HDR_DLP_FLAG_BIT] && flit[8*DLP_BYTE+31];
        bit hit;

        // replayed flits are numbered from 0 at each backward step of SEQ
        if (flit[1:0] == KIND_PAYLOAD) begin
          if (flit[8*SEQ_BYTE+:8] != last_seq + 8'd1) replay_position = 0;
          else if (replay_position >= 0) replay_position++;
          last_seq = flit[8*SEQ_BYTE+:8];
        end
        hit = hit_count[tx_side] > 0 && aimed(flit);

        if (hit && hit_skip[tx_side] > 0) begin
          hit_skip[tx_side]--;
          hit = 1'b0;
        end
        if (hit && hit_fault[tx_side] != FAULT_CORRUPT && queued) begin
          sent = rewrite(flit, hit_fault[tx_side]);
          hit_count[tx_side]--;
          rewritten[tx_side]++;
          $display("cycle %0d: channel %s: %s on SEQ %0d", cycle, side_name(tx_side),
                   hit_fault[tx_side].name(), flit[8*SEQ_BYTE+:8]);
        end else if ((hit && hit_fault[tx_side] == FAULT_CORRUPT) || blackout[tx_side] ||
                     rng.ppm(ber_ppm)) begin
          sent = flit ^ error_pattern(!queued);
          if (hit) hit_count[tx_side]--;
          corrupted[tx_side]++;
        end

        if (queued) line[line.size()-1] = sent[BEAT_W-1:0];
        due.push_back(cycle + rtt / 2 - 1);
        line.push_back(sent[2*BEAT_W-1:BEAT_W]);
        previous_marker = marker && !mode_active[tx_side];
        beat_one = 1'b0;
      end
    endfunction

    function bit pop(output beat_t data);
      if (due.size() == 0 || due[0] > cycle) return 1'b0;
      data = line.pop_front();
      void'(due.pop_front());
      return 1'b1;
    endfunction
  endclass

endpackage
