// CRC-32 block matrices shared by RDI transmit and receive
package ptm_crc_block_pkg;
  import ptm_pkg::BEAT_W;
  import ptm_pkg::B1_CRC_COVER_W;
  import ptm_crc_pkg::CRC_B1_COL;

  localparam int CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hedb8_8320;

  // Raw CRC register after a run of zero bits.
  function automatic logic [CRC_W-1:0] crc_shift(input logic [CRC_W-1:0] start, input int bits);
    logic [CRC_W-1:0] value;
    value = start;
    for (int n = 0; n < bits; n++) value = (value >> 1) ^ (value[0] ? CRC_POLY : '0);
    return value;
  endfunction

  // The first 32 columns of the 128-byte block matrix. Beat 1 enters the matrix behind four zero
  // bytes, which leave the register at zero, so the other columns are the beat 1 table.
  function automatic logic [CRC_W-1:0][CRC_W-1:0] lead_columns();
    logic [CRC_W-1:0][CRC_W-1:0] columns;
    for (int i = 0; i < CRC_W; i++) columns[i] = crc_shift(CRC_B1_COL[i], CRC_W);
    return columns;
  endfunction

  // Beat 0's share is pushed through the 992 covered bits of beat 1.
  function automatic logic [CRC_W-1:0][CRC_W-1:0] tail_columns();
    logic [CRC_W-1:0][CRC_W-1:0] columns;
    for (int i = 0; i < CRC_W; i++) columns[i] = crc_shift(CRC_W'(1) << i, B1_CRC_COVER_W);
    return columns;
  endfunction

  localparam logic [CRC_W-1:0][CRC_W-1:0] LEAD_COL = lead_columns();
  localparam logic [CRC_W-1:0][CRC_W-1:0] TAIL_COL = tail_columns();

  // One beat through the block matrix: beat 0 as it stands, beat 1 behind four zero bytes.
  function automatic logic [CRC_W-1:0] block_crc(input logic [BEAT_W-1:0] word);
    logic [CRC_W-1:0] value;
    value = '0;
    for (int i = 0; i < CRC_W; i++) if (word[i]) value ^= LEAD_COL[i];
    for (int i = CRC_W; i < BEAT_W; i++) if (word[i]) value ^= CRC_B1_COL[i-CRC_W];
    return value;
  endfunction

  function automatic logic [CRC_W-1:0] tail_crc_of(input logic [CRC_W-1:0] head);
    logic [CRC_W-1:0] value;
    value = '0;
    for (int i = 0; i < CRC_W; i++) if (head[i]) value ^= TAIL_COL[i];
    return value;
  endfunction

endpackage
