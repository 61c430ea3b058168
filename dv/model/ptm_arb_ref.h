/* Reference model of the two-stack arbiter at its ports, called over DPI */
#ifndef PTM_ARB_REF_H
#define PTM_ARB_REF_H

#include <stdint.h>

/* Beats cross DPI as bit [1023:0]: word w holds bytes 4w..4w+3, byte 0 in bits 7:0. */
#define PTM_ARB_REF_BEAT_WORDS 32

/* link states as on ad_pl_state_sts */
#define PTM_ARB_REF_RESET 0
#define PTM_ARB_REF_ACTIVE 1
#define PTM_ARB_REF_RETRAIN 2
#define PTM_ARB_REF_LINK_ERROR 3

/* Figures for ptm_arb_ref_stat, per stack where a stack is given */
enum ptm_arb_ref_stat_e {
  PTM_ARB_REF_STAT_WAIT_FLITS,
  PTM_ARB_REF_STAT_WAIT_CYCLES,
  PTM_ARB_REF_STAT_DLLP_ACCEPTED,
  PTM_ARB_REF_STAT_DLLP_DROPPED,
  PTM_ARB_REF_STAT_REPLACED_AT_TAKE,
  PTM_ARB_REF_STAT_FULL_AFTER_TAKE,
  PTM_ARB_REF_STAT_NUM
};

#ifdef __cplusplus
extern "C" {
#endif

/* handle and map table */
void *ptm_arb_ref_new(int dllp_w);
void ptm_arb_ref_map_write(void *handle, int row, uint32_t value);
int ptm_arb_ref_map_tx(void *handle, int stack, int ofc, int byte0);
int ptm_arb_ref_map_rx(void *handle, int ofc, int byte0);

/* inputs of the cycle that ends at the next edge, then the edge */
void ptm_arb_ref_stack_in(void *handle, int stack, int lp_valid, const uint32_t *lp_data,
                          int pl_trdy, int dllp_valid, uint32_t dllp, int dllp_ofc);
void ptm_arb_ref_adapter_in(void *handle, int pl_trdy, int pl_valid, const uint32_t *pl_data,
                            int dllp_valid, uint32_t dllp, int dllp_ofc, int state,
                            int nio_req);
void ptm_arb_ref_apb_in(void *handle, int psel, int penable, int pwrite, int paddr,
                        uint32_t pwdata, int pstrb);
int ptm_arb_ref_edge(void *handle, int rst_n);

/* outputs of the cycle after the last edge, 0 when they match the model */
int ptm_arb_ref_check_stack(void *handle, int stack, int rst_n, int pl_trdy, int pl_valid,
                            const uint32_t *pl_data, int dllp_valid, uint32_t dllp,
                            int dllp_ofc, int state_sts, int nio_req);
int ptm_arb_ref_check_adapter(void *handle, int lp_valid, const uint32_t *lp_data,
                              int dllp_valid, uint32_t dllp, int dllp_ofc);
int ptm_arb_ref_check_apb(void *handle, int rst_n, int pready, int pslverr, uint32_t prdata,
                          int irq);
const char *ptm_arb_ref_message(void *handle);

/* model state for the bench's figures and directed tests */
int64_t ptm_arb_ref_stat(void *handle, int stack, int which);
void ptm_arb_ref_trace(void *handle, int on);

/* register header constants, for the bench */
int ptm_arb_ref_const(const char *name);

#ifdef __cplusplus
}
#endif

#endif
