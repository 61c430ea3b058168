/* Transaction-level reference model of the PCIe-to-AXI bridge, called over DPI */
#ifndef PTM_AXB_REF_H
#define PTM_AXB_REF_H

#include <stdint.h>

/* Data crosses DPI as bit [255:0] and headers as bit [127:0]: word w holds bits 32w+31:32w. */
#define PTM_AXB_REF_DATA_WORDS 8
#define PTM_AXB_REF_HDR_WORDS 4

/* Every call carries t, the count of clock edges, and describes what transferred at edge t.
   Calls come in edge order; within one edge, inputs (apb_write, link, s_aw, s_w, s_ar, m_b,
   m_r, rx_beat) go before the checks of that edge's outputs. Check calls return 0 when the
   observation is one the specification allows, otherwise 1 with a message in last_error. */

#ifdef __cplusplus
extern "C" {
#endif

/* handle */
void *ptm_axb_ref_new(int axi_id_w);
void ptm_axb_ref_free(void *handle);
const char *ptm_axb_ref_last_error(void *handle);
void ptm_axb_ref_trace(void *handle, int on);

/* reset: everything in flight is forgotten; t is the last edge that samples rst_n low */
void ptm_axb_ref_reset(void *handle, int64_t t);

/* APB access completing at edge t (access phase with pready), checked against pslverr and,
   for a read, prdata; registers with a free edge accept every value the spec allows */
int ptm_axb_ref_apb_write(void *handle, int64_t t, int addr, uint32_t data, int strb,
                          int pslverr);
int ptm_axb_ref_apb_read(void *handle, int64_t t, int addr, uint32_t prdata, int pslverr);

/* tl_link_up: t is the first edge that samples the new value */
void ptm_axb_ref_link(void *handle, int64_t t, int up);

/* s_axi requests: AW, W and AR handshakes */
void ptm_axb_ref_s_aw(void *handle, int64_t t, int id, uint64_t addr, int len, int size,
                      int burst, int lock);
void ptm_axb_ref_s_w(void *handle, int64_t t, const uint32_t *data, uint32_t strb, int last);
void ptm_axb_ref_s_ar(void *handle, int64_t t, int id, uint64_t addr, int len, int size,
                      int burst, int lock);

/* s_axi responses: B and R handshakes */
int ptm_axb_ref_s_b(void *handle, int64_t t, int id, int resp);
int ptm_axb_ref_s_r(void *handle, int64_t t, int id, const uint32_t *data, int resp, int last);

/* m_axi requests: AW, W and AR handshakes */
int ptm_axb_ref_m_aw(void *handle, int64_t t, int id, uint64_t addr, int len, int size,
                     int burst, int lock, int cache, int prot);
int ptm_axb_ref_m_w(void *handle, int64_t t, const uint32_t *data, uint32_t strb, int last);
int ptm_axb_ref_m_ar(void *handle, int64_t t, int id, uint64_t addr, int len, int size,
                     int burst, int lock, int cache, int prot);

/* m_axi responses returned by the bench's memory: B and R handshakes */
void ptm_axb_ref_m_b(void *handle, int64_t t, int resp);
void ptm_axb_ref_m_r(void *handle, int64_t t, const uint32_t *data, int resp, int last);

/* tl_rx: every beat with tl_rx_valid, link up or not */
void ptm_axb_ref_rx_beat(void *handle, int64_t t, int sop, int eop, const uint32_t *hdr,
                         const uint32_t *data);

/* tl_tx: every transferred beat, with the credit limits and infinite flags sampled at t */
int ptm_axb_ref_tx_beat(void *handle, int64_t t, int sop, int eop, const uint32_t *hdr,
                        const uint32_t *data, int fc_ph, int fc_pd, int fc_nph, int fc_npd,
                        int fc_cplh, int fc_cpld, int fc_inf);

/* tl_rx_ret_*: every edge at which any count is nonzero */
int ptm_axb_ref_rx_credits(void *handle, int64_t t, int ph, int pd, int nph, int npd);

/* tl_rx_buffers_empty and irq: the first edge that samples each new value */
int ptm_axb_ref_rx_empty(void *handle, int64_t t, int empty);
int ptm_axb_ref_irq(void *handle, int64_t t, int irq);

/* outputs the model still expects (TLPs, AXI beats and responses, credit returns), for the
   bench's drain loop */
int ptm_axb_ref_pending(void *handle);

/* end of test at edge t, traffic stopped: fails on every expected output that never came and
   on credits that were due and never returned */
int ptm_axb_ref_finish(void *handle, int64_t t);

/* predictions for messages and directed tests; a value with a free edge gives its upper end */
uint32_t ptm_axb_ref_counter(void *handle, int n);
uint32_t ptm_axb_ref_err_status(void *handle);
uint32_t ptm_axb_ref_err_log(void *handle, int k); /* k 0: ERR_LOG, 1 to 4: ERR_LOG_HDR(k-1) */

#ifdef __cplusplus
}
#endif

#endif
