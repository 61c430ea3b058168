// Bridge units to control and receive parsing: buffer levels and idle flags for STATUS
interface ptm_axb_status_if;
  import ptm_axb_pkg::*;

  logic [7:0] ob_posted_lines;
  logic [5:0] tags_outstanding;
  logic [5:0] tags_quarantined;
  logic [8:0] cpl_lines;
  logic [7:0] ib_posted_lines;
  logic       ib_write_idle;
  logic [7:0] ib_cpl_lines;
  logic [4:0] np_entries;
  logic       ib_read_idle;
  logic       rx_buffers_empty;

  modport ob_write(output ob_posted_lines);
  modport cpl_rx(output tags_outstanding, tags_quarantined, cpl_lines);
  modport ib_write(output ib_posted_lines, ib_write_idle);
  modport ib_read(output ib_cpl_lines, np_entries, ib_read_idle);
  modport rx_parse(input ib_write_idle, ib_read_idle, output rx_buffers_empty);
  modport ctrl(
      input ob_posted_lines, tags_outstanding, tags_quarantined, cpl_lines, ib_posted_lines,
      ib_write_idle, ib_cpl_lines, np_entries, ib_read_idle, rx_buffers_empty
  );
endinterface
