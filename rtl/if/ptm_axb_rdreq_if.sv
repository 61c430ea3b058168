// Outbound reads to completion receive: AR descriptors with their buffer space, MRd tags
interface ptm_axb_rdreq_if;
  import ptm_axb_pkg::*;

  // Space: lines space_base onwards are the next to be reserved, space_avail of them are free.
  // An AR descriptor transfers with ar_valid and ar_ready and reserves ar.lines lines from
  // space_base (ar.base_line carries that value). An MRd registers with mrd_valid and tag_valid
  // in one cycle and takes tag, the head of the free list.
  logic [CPL_LINE_W-1:0] space_base;
  logic [  CPL_LINE_W:0] space_avail;
  logic                  ar_valid;
  logic                  ar_ready;
  ptm_ar_desc_t          ar;
  logic                  tag_valid;
  logic [     TAG_W-1:0] tag;
  logic                  mrd_valid;
  ptm_mrd_desc_t         mrd;

  // tx_arb reports every MRd whose sop leaves on tl_tx, which starts its completion timer
  logic                  np_sent;
  logic [     TAG_W-1:0] np_sent_tag;

  modport ob_read(output ar_valid, ar, mrd_valid, mrd, input space_base, space_avail, ar_ready,
                  tag_valid, tag);
  modport cpl_rx(input ar_valid, ar, mrd_valid, mrd, np_sent, np_sent_tag,
                 output space_base, space_avail, ar_ready, tag_valid, tag);
  modport tx_arb(output np_sent, np_sent_tag);
endinterface
