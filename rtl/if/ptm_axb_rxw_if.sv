// Receive parsing to inbound writes: posted payload beats, the commit of each write, credits
interface ptm_axb_rxw_if;
  import ptm_axb_pkg::*;

  // Payload beats of a posted write arrive DW-packed from lane 0, beat_dws DWs in each (8 but
  // in the last). At its end the write is either committed with its record or aborted, in which
  // case its beats are forgotten. Credits guarantee room. ib_write returns each committed write's
  // credits with free_ph and free_pd once its data has left the buffer.
  logic                  beat_valid;
  logic [    DATA_W-1:0] beat_data;
  logic [           3:0] beat_dws;
  logic                  commit;
  logic                  abort;
  ptm_ib_write_t         write;
  logic                  free_ph;
  logic [DCREDIT_W-1:0]  free_pd;

  modport rx_parse(output beat_valid, beat_data, beat_dws, commit, abort, write,
                   input free_ph, free_pd);
  modport ib_write(input beat_valid, beat_data, beat_dws, commit, abort, write,
                   output free_ph, free_pd);
endinterface
