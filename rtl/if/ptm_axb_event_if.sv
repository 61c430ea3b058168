// Every bridge unit to control: counted events, error classes and the error log capture
interface ptm_axb_event_if;
  import ptm_axb_pkg::*;

  // count[n] adds one to counter n and error[c] raises error class c. log_valid offers the
  // header of the TLP behind error class log_class to the first-error log.
  logic [CNT_NUM-1:0] count;
  logic [ERR_NUM-1:0] error;
  logic               log_valid;
  logic [  ERR_W-1:0] log_class;
  logic [  HDR_W-1:0] log_hdr;

  modport unit(output count, error, log_valid, log_class, log_hdr);
  modport ctrl(input count, error, log_valid, log_class, log_hdr);
endinterface
