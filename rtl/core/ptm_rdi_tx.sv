// RDI transmit: CRC-32 over each flit, a four-flit output FIFO and the late DLP pick.
// Each beat goes through one shared 1024-input XOR matrix, and the combine stage shifts beat 0's
// share across the 124 covered bytes of beat 1 before it writes the CRC into beat 1. The CRC leaves
// the DLP bytes and flag out, so the output register picks a DLLP as it loads beat 0 and patches
// beat 1 and its CRC when that loads. Flits stay in the FIFO until their beat 1 has left, which
// lets a Retrain rewind a half-sent flit.
module ptm_rdi_tx
  import ptm_pkg::*;
  import ptm_crc_pkg::*;
  import ptm_crc_block_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptm_ctrl_if.unit        ctrl,
    ptm_event_if.rdi_tx_src ev,
    ptm_txbeat_if.dst       in,
    ptm_pick_if.picker      pick,

    output logic              rdi_lp_valid,
    output logic [BEAT_W-1:0] rdi_lp_data,
    input  logic              rdi_pl_trdy
);

  localparam int FIFO_FLITS = 4;
  localparam int FIFO_BEATS = 2 * FIFO_FLITS;
  localparam int INDEX_W = $clog2(FIFO_BEATS);
  localparam int PTR_W = INDEX_W + 1;
  localparam int RESERVE_W = $clog2(FIFO_FLITS + 1);

  function automatic logic [CRC_W-1:0] dlp_correction(input logic [DLLP_BITS-1:0] picked,
                                                      input logic flag);
    logic [CRC_W-1:0] value;
    value = flag ? CRC_B0_COL[HDR_DLP_FLAG_BIT] : '0;
    for (int i = 0; i < DLLP_BITS; i++) if (picked[i]) value ^= CRC_B1_COL[B1_DLP_LSB+i];
    return value;
  endfunction

  logic flush;
  logic active;

  assign flush  = ctrl.state == LINK_RESET;
  assign active = ctrl.state == LINK_ACTIVE;

  // Matrix stage

  logic              flit_fixed_q;
  logic              beat_fixed;
  logic [BEAT_W-1:0] clean_data;
  logic [BEAT_W-1:0] matrix_in;
  logic [ CRC_W-1:0] beat_crc;

  logic              matrix_valid_q;
  logic              matrix_beat_q;
  logic              matrix_fixed_q;
  logic [BEAT_W-1:0] matrix_data_q;
  logic [ CRC_W-1:0] matrix_crc_q;

  // dlp_fixed is taken from beat 0 and held for beat 1
  assign beat_fixed = in.beat ? flit_fixed_q : in.dlp_fixed;

  always_comb begin
    clean_data = in.data;
    if (!beat_fixed && !in.beat) clean_data[HDR_DLP_FLAG_BIT] = 1'b0;
    if (!beat_fixed && in.beat) clean_data[B1_DLP_LSB+:DLLP_BITS] = '0;
    matrix_in = in.beat ? {clean_data[B1_CRC_COVER_W-1:0], CRC_W'(0)} : clean_data;
  end

  assign beat_crc = block_crc(matrix_in);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      matrix_valid_q <= 1'b0;
      matrix_beat_q  <= 1'b0;
      matrix_fixed_q <= 1'b0;
      flit_fixed_q   <= 1'b0;
    end else begin
      matrix_valid_q <= in.valid && !flush;
      if (in.valid) begin
        matrix_beat_q  <= in.beat;
        matrix_fixed_q <= beat_fixed;
      end
      if (in.valid && !in.beat) flit_fixed_q <= in.dlp_fixed;
    end
  end

  // Loaded every cycle and used only with matrix_valid_q, to save an enable on 1056 bits
  always_ff @(posedge clk) begin
    matrix_data_q <= clean_data;
    matrix_crc_q  <= beat_crc;
  end

  // Combine stage

  logic [ CRC_W-1:0] tail_crc;
  logic [ CRC_W-1:0] head_crc_q;
  logic [ CRC_W-1:0] flit_crc;
  logic [BEAT_W-1:0] write_data;

  assign tail_crc = tail_crc_of(matrix_crc_q);

  assign flit_crc = CRC_ZERO_BODY ^ head_crc_q ^ matrix_crc_q;

  always_comb begin
    write_data = matrix_data_q;
    if (matrix_beat_q) write_data[B1_CRC_LSB+:CRC_W] = flit_crc;
  end

  always_ff @(posedge clk) begin
    if (matrix_valid_q && !matrix_beat_q) head_crc_q <= tail_crc;
  end

  // Output FIFO

  logic [FIFO_BEATS-1:0][BEAT_W-1:0] fifo_data_q;
  logic [FIFO_BEATS-1:0] fifo_fixed_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] free_ptr_q;
  logic fifo_write;
  logic beat_ready;
  logic [BEAT_W-1:0] head_data;
  logic head_fixed;
  logic head_beat;

  assign fifo_write = matrix_valid_q && !flush;
  assign beat_ready = write_ptr_q != read_ptr_q;
  assign head_data  = fifo_data_q[read_ptr_q[INDEX_W-1:0]];
  assign head_fixed = fifo_fixed_q[read_ptr_q[INDEX_W-1:0]];

  // Flits start at even entries, so the pointer's low bit is the beat number.
  assign head_beat  = read_ptr_q[0];

  // Entries are separate registers because the flow refuses a memory of this size.
  for (genvar entry = 0; entry < FIFO_BEATS; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (fifo_write && write_ptr_q[INDEX_W-1:0] == INDEX_W'(entry))
        fifo_data_q[entry] <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_fixed_q <= '0;
    end else if (fifo_write) begin
      fifo_fixed_q[write_ptr_q[INDEX_W-1:0]] <= matrix_fixed_q;
    end
  end

  // Output register and DLP pick

  logic                 out_valid_q;
  logic                 out_beat_q;
  logic [   BEAT_W-1:0] out_data_q;
  logic                 beat_sent;
  logic                 flit_sent;
  logic                 load;
  logic                 commit;
  logic                 head_picked_q;
  logic                 reuse_pick;
  logic                 fresh_pick;
  logic [DLLP_BITS-1:0] pick_dllp_q;
  logic                 pick_flag_q;
  logic                 flag_now;
  logic [   BEAT_W-1:0] load_data;

  assign rdi_lp_valid = out_valid_q && active;
  assign rdi_lp_data = out_data_q;
  assign beat_sent = rdi_lp_valid && rdi_pl_trdy;
  assign flit_sent = beat_sent && out_beat_q;
  assign load = active && beat_ready && (!out_valid_q || beat_sent);

  // A beat 0 loaded at the edge the link leaves Active is never driven, because rdi_lp_valid
  // drops with the state. That load must not pick, and the flit picks when it loads again.
  assign commit = load && !head_beat && ctrl.state_next == LINK_ACTIVE;

  // A flit rewound by Retrain keeps what it picked the first time.
  assign reuse_pick = head_picked_q && !flit_sent;
  assign fresh_pick = commit && !head_fixed && !reuse_pick;
  assign pick.pick = fresh_pick && pick.avail;
  assign flag_now = reuse_pick ? pick_flag_q : pick.avail && pick.ofc;

  always_comb begin
    load_data = head_data;
    if (!head_fixed && !head_beat) load_data[HDR_DLP_FLAG_BIT] = flag_now;
    if (!head_fixed && head_beat) begin
      load_data[B1_DLP_LSB+:DLLP_BITS] = pick_dllp_q;
      load_data[B1_CRC_LSB+:CRC_W] = head_data[B1_CRC_LSB+:CRC_W] ^
          dlp_correction(pick_dllp_q, pick_flag_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_beat_q    <= 1'b0;
      head_picked_q <= 1'b0;
      pick_dllp_q   <= '0;
      pick_flag_q   <= 1'b0;
    end else if (flush) begin
      out_valid_q   <= 1'b0;
      out_beat_q    <= 1'b0;
      head_picked_q <= 1'b0;
    end else begin
      if (!active) out_valid_q <= 1'b0;
      else if (load) out_valid_q <= 1'b1;
      else if (beat_sent) out_valid_q <= 1'b0;

      if (load) out_beat_q <= head_beat;

      if (commit) head_picked_q <= 1'b1;
      else if (flit_sent) head_picked_q <= 1'b0;

      if (fresh_pick) begin
        pick_dllp_q <= pick.avail ? pick.dllp : '0;
        pick_flag_q <= pick.avail && pick.ofc;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) out_data_q <= load_data;
  end

  // FIFO pointers

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      free_ptr_q  <= '0;
    end else begin
      if (fifo_write) write_ptr_q <= write_ptr_q + PTR_W'(1);

      // Retrain rewinds to the oldest flit whose beat 1 has not left
      if (!active) read_ptr_q <= free_ptr_q;
      else if (load) read_ptr_q <= read_ptr_q + PTR_W'(1);

      if (flit_sent) free_ptr_q <= free_ptr_q + PTR_W'(2);
    end
  end

  // Flit credits

  logic [RESERVE_W-1:0] reserved_q;
  logic [RESERVE_W-1:0] reserved_next;
  logic                 credit_q;

  always_comb begin
    reserved_next = reserved_q;
    if (in.issue) reserved_next = reserved_next + RESERVE_W'(1);
    if (flit_sent) reserved_next = reserved_next - RESERVE_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      reserved_q <= '0;
      credit_q   <= 1'b0;
    end else begin
      reserved_q <= reserved_next;
      credit_q   <= reserved_next < RESERVE_W'(FIFO_FLITS);
    end
  end

  assign in.credit = credit_q;

  // Events

  logic flit_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) flit_out_q <= 1'b0;
    else flit_out_q <= flit_sent;
  end

  assign ev.rdi_tx.flit_out = flit_out_q;

endmodule
