#include <string.h>

#include "../../sw/gtm_regs.h"

/* The simulator builds this file as C++, and the DPI names must stay unmangled */
#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  unsigned    addr0;
  unsigned    addr1;  /* class 1, or addr0 for a single register */
  unsigned    reset;
  unsigned    mask;
} header_reg_t;

#define FIELD(reg, field) (GTM_##reg##_##field##_MASK << GTM_##reg##_##field##_SHIFT)
#define ONE(reg, m) {#reg, GTM_##reg, GTM_##reg, GTM_##reg##_RESET, (m)}
#define PER_CLASS(reg, m) {#reg, GTM_##reg(0), GTM_##reg(1), GTM_##reg##_RESET, (m)}
#define COUNTER(reg) {#reg, GTM_##reg(0), GTM_##reg(1), 0u, 0xFFFFFFFFu}
#define COUNTER_ONE(reg) {#reg, GTM_##reg, GTM_##reg, 0u, 0xFFFFFFFFu}

#define PCP_MASK(reg)                                                                           \
  ((GTM_##reg##_CLASS_MASK << GTM_##reg##_CLASS_SHIFT(0)) |                                    \
   (GTM_##reg##_CLASS_MASK << GTM_##reg##_CLASS_SHIFT(1)) |                                    \
   (GTM_##reg##_CLASS_MASK << GTM_##reg##_CLASS_SHIFT(2)) |                                    \
   (GTM_##reg##_CLASS_MASK << GTM_##reg##_CLASS_SHIFT(3)) |                                    \
   (GTM_##reg##_CLASS_MASK << GTM_##reg##_CLASS_SHIFT(4)) |                                    \
   (GTM_##reg##_CLASS_MASK << GTM_##reg##_CLASS_SHIFT(5)) |                                    \
   (GTM_##reg##_CLASS_MASK << GTM_##reg##_CLASS_SHIFT(6)) |                                    \
   (GTM_##reg##_CLASS_MASK << GTM_##reg##_CLASS_SHIFT(7)))

#define ALPHA_MASK(reg)                                                                         \
  ((GTM_##reg##_ALPHA_MASK << GTM_##reg##_ALPHA_SHIFT(0)) |                                    \
   (GTM_##reg##_ALPHA_MASK << GTM_##reg##_ALPHA_SHIFT(1)) |                                    \
   (GTM_##reg##_ALPHA_MASK << GTM_##reg##_ALPHA_SHIFT(2)) |                                    \
   (GTM_##reg##_ALPHA_MASK << GTM_##reg##_ALPHA_SHIFT(3)) |                                    \
   (GTM_##reg##_ALPHA_MASK << GTM_##reg##_ALPHA_SHIFT(4)) |                                    \
   (GTM_##reg##_ALPHA_MASK << GTM_##reg##_ALPHA_SHIFT(5)) |                                    \
   (GTM_##reg##_ALPHA_MASK << GTM_##reg##_ALPHA_SHIFT(6)) |                                    \
   (GTM_##reg##_ALPHA_MASK << GTM_##reg##_ALPHA_SHIFT(7)))

#define PORT_CTRL_MASK(reg)                                                                     \
  (FIELD(reg, DEFAULT_CLASS) | FIELD(reg, PFC_RX_EN) | FIELD(reg, PFC_TX_EN))

static const header_reg_t header_regs[] = {
  /* GLOBAL AND INTERRUPT */
  ONE(ID, FIELD(ID, ID)),
  ONE(LOCAL_RATE, FIELD(LOCAL_RATE, LOCAL_RATE)),
  ONE(QUANTA_STEP, FIELD(QUANTA_STEP, QUANTA_STEP)),
  ONE(IRQ_STATUS, FIELD(IRQ_STATUS, CAUSE)),
  ONE(IRQ_ENABLE, FIELD(IRQ_ENABLE, ENABLE)),
  ONE(CNT_CLEAR, FIELD(CNT_CLEAR, ALL)),

  /* PORTS */
  ONE(LOCAL_PCP_MAP, PCP_MASK(LOCAL_PCP_MAP)),
  ONE(LOCAL_PORT_CTRL, PORT_CTRL_MASK(LOCAL_PORT_CTRL)),
  ONE(LOCAL_PAUSE_TIME, FIELD(LOCAL_PAUSE_TIME, PAUSE_TIME)),
  ONE(LOCAL_SRC_MAC_LO, FIELD(LOCAL_SRC_MAC_LO, SRC_MAC_LO)),
  ONE(LOCAL_SRC_MAC_HI, FIELD(LOCAL_SRC_MAC_HI, SRC_MAC_HI)),
  ONE(LOCAL_STRICT, FIELD(LOCAL_STRICT, STRICT)),
  PER_CLASS(LOCAL_DRR_QUANTUM, FIELD(LOCAL_DRR_QUANTUM, QUANTUM)),
  ONE(SPAN_PCP_MAP, PCP_MASK(SPAN_PCP_MAP)),
  ONE(SPAN_PORT_CTRL, PORT_CTRL_MASK(SPAN_PORT_CTRL)),
  ONE(SPAN_PAUSE_TIME, FIELD(SPAN_PAUSE_TIME, PAUSE_TIME)),
  ONE(SPAN_SRC_MAC_LO, FIELD(SPAN_SRC_MAC_LO, SRC_MAC_LO)),
  ONE(SPAN_SRC_MAC_HI, FIELD(SPAN_SRC_MAC_HI, SRC_MAC_HI)),
  ONE(SPAN_STRICT, FIELD(SPAN_STRICT, STRICT)),
  PER_CLASS(SPAN_DRR_QUANTUM, FIELD(SPAN_DRR_QUANTUM, QUANTUM)),

  /* ADMISSION */
  ONE(L2S_LOSSLESS, FIELD(L2S_LOSSLESS, LOSSLESS)),
  ONE(L2S_ALPHA, ALPHA_MASK(L2S_ALPHA)),
  ONE(L2S_POOL_LIMIT, FIELD(L2S_POOL_LIMIT, POOL_LIMIT)),
  ONE(L2S_HEADROOM, FIELD(L2S_HEADROOM, HEADROOM)),
  ONE(L2S_XON_DELTA, FIELD(L2S_XON_DELTA, XON_DELTA)),
  ONE(S2L_LOSSLESS, FIELD(S2L_LOSSLESS, LOSSLESS)),
  ONE(S2L_ALPHA, ALPHA_MASK(S2L_ALPHA)),
  ONE(S2L_POOL_LIMIT, FIELD(S2L_POOL_LIMIT, POOL_LIMIT)),
  ONE(S2L_SPAN_KM, FIELD(S2L_SPAN_KM, SPAN_KM)),
  ONE(S2L_HDRM_EXTRA, FIELD(S2L_HDRM_EXTRA, HDRM_EXTRA)),
  ONE(S2L_XON_DELTA, FIELD(S2L_XON_DELTA, XON_DELTA)),

  /* DEEP PATH */
  ONE(SPILL_CTRL, FIELD(SPILL_CTRL, ENABLE)),
  ONE(RESERVE_CELLS, FIELD(RESERVE_CELLS, RESERVE_CELLS)),
  ONE(FLUSH_CYCLES, FIELD(FLUSH_CYCLES, FLUSH_CYCLES)),
  ONE(HBM_BASE_LO, FIELD(HBM_BASE_LO, HBM_BASE_LO)),
  ONE(HBM_BASE_HI, FIELD(HBM_BASE_HI, HBM_BASE_HI)),
  ONE(SEG_COUNT, FIELD(SEG_COUNT, SEG_COUNT)),
  PER_CLASS(SPILL_CELLS, FIELD(SPILL_CELLS, SPILL_CELLS)),
  PER_CLASS(REFILL_CELLS, FIELD(REFILL_CELLS, REFILL_CELLS)),

  /* STATUS */
  ONE(PAUSE, FIELD(PAUSE, LOCAL_PAUSE) | FIELD(PAUSE, SPAN_PAUSE)),
  ONE(XOFF, FIELD(XOFF, L2S_XOFF) | FIELD(XOFF, S2L_XOFF)),
  ONE(SPILL_MODE, FIELD(SPILL_MODE, SPILL_MODE) | FIELD(SPILL_MODE, CLK_EN)),
  ONE(SEG_USED, FIELD(SEG_USED, SEG_USED)),
  ONE(POOL_A_FREE, FIELD(POOL_A_FREE, POOL_A_FREE)),
  ONE(POOL_B_FREE, FIELD(POOL_B_FREE, POOL_B_FREE)),
  ONE(L2S_TOTAL, FIELD(L2S_TOTAL, L2S_TOTAL)),
  ONE(S2L_TOTAL, FIELD(S2L_TOTAL, S2L_TOTAL)),
  ONE(S2L_HEADROOM, FIELD(S2L_HEADROOM, S2L_HEADROOM)),
  PER_CLASS(L2S_USE, FIELD(L2S_USE, L2S_USE)),
  PER_CLASS(S2L_USE, FIELD(S2L_USE, S2L_USE)),

  /* COUNTERS */
  COUNTER(LOCAL_RX_FRAMES),
  COUNTER(LOCAL_RX_BYTES),
  COUNTER(LOCAL_TX_FRAMES),
  COUNTER(LOCAL_TX_BYTES),
  COUNTER(LOCAL_RX_ERR),
  COUNTER(LOCAL_RUNT),
  COUNTER(LOCAL_GIANT),
  COUNTER(LOCAL_MAC_CTRL),
  COUNTER(LOCAL_PFC_RX),
  COUNTER(LOCAL_PFC_TX),
  COUNTER(SPAN_RX_FRAMES),
  COUNTER(SPAN_RX_BYTES),
  COUNTER(SPAN_TX_FRAMES),
  COUNTER(SPAN_TX_BYTES),
  COUNTER(SPAN_RX_ERR),
  COUNTER(SPAN_RUNT),
  COUNTER(SPAN_GIANT),
  COUNTER(SPAN_MAC_CTRL),
  COUNTER(SPAN_PFC_RX),
  COUNTER(SPAN_PFC_TX),
  COUNTER(L2S_ACCEPT_FRAMES),
  COUNTER(L2S_ACCEPT_BYTES),
  COUNTER(L2S_LOSSY_DROP),
  COUNTER(L2S_OVERRUN_DROP),
  COUNTER(S2L_ACCEPT_FRAMES),
  COUNTER(S2L_ACCEPT_BYTES),
  COUNTER(S2L_LOSSY_DROP),
  COUNTER(S2L_OVERRUN_DROP),
  COUNTER(S2L_SPILL_FRAMES),
  COUNTER(S2L_SPILL_BYTES),
  COUNTER(REFILL_FRAMES),
  COUNTER(REFILL_BYTES),
  COUNTER(HBM_ERR_FRAMES),
  COUNTER(HBM_LOST_FRAMES),
  COUNTER(SEG_DROP_FRAMES),
  COUNTER_ONE(HBM_WR_RESP_ERR),
  COUNTER_ONE(HBM_RD_RESP_ERR),
};

/* Looks a register up by its name in the map. Returns 0 when the header lacks it. */
int gtm_header_reg(const char *name, int *addr0, int *addr1, int *reset, int *mask) {
  for (unsigned i = 0; i < sizeof(header_regs) / sizeof(header_regs[0]); i++) {
    if (strcmp(header_regs[i].name, name) == 0) {
      *addr0 = (int)header_regs[i].addr0;
      *addr1 = (int)header_regs[i].addr1;
      *reset = (int)header_regs[i].reset;
      *mask  = (int)header_regs[i].mask;
      return 1;
    }
  }
  return 0;
}

int gtm_header_count(void) { return (int)(sizeof(header_regs) / sizeof(header_regs[0])); }

/* Interrupt cause bits and write limits */
int gtm_header_const(const char *name) {
  if (strcmp(name, "IRQ_L2S_OVERRUN") == 0) return (int)GTM_IRQ_L2S_OVERRUN;
  if (strcmp(name, "IRQ_S2L_OVERRUN") == 0) return (int)GTM_IRQ_S2L_OVERRUN;
  if (strcmp(name, "IRQ_HBM_WR_ERR") == 0) return (int)GTM_IRQ_HBM_WR_ERR;
  if (strcmp(name, "IRQ_HBM_RD_ERR") == 0) return (int)GTM_IRQ_HBM_RD_ERR;
  if (strcmp(name, "IRQ_SEG_DROP") == 0) return (int)GTM_IRQ_SEG_DROP;
  if (strcmp(name, "IRQ_FRAMES_LOST") == 0) return (int)GTM_IRQ_FRAMES_LOST;
  if (strcmp(name, "QUANTA_STEP_MIN") == 0) return (int)GTM_QUANTA_STEP_MIN;
  if (strcmp(name, "PAUSE_TIME_MIN") == 0) return (int)GTM_PAUSE_TIME_MIN;
  if (strcmp(name, "DRR_QUANTUM_MIN") == 0) return (int)GTM_DRR_QUANTUM_MIN;
  if (strcmp(name, "REFILL_CELLS_MIN") == 0) return (int)GTM_REFILL_CELLS_MIN;
  if (strcmp(name, "RESERVE_CELLS_MIN") == 0) return (int)GTM_RESERVE_CELLS_MIN;
  if (strcmp(name, "SEG_COUNT_MIN") == 0) return (int)GTM_SEG_COUNT_MIN;
  if (strcmp(name, "ALPHA_CODE_MAX") == 0) return (int)GTM_ALPHA_CODE_MAX;
  if (strcmp(name, "SEG_COUNT_MAX") == 0) return (int)GTM_SEG_COUNT_MAX;
  if (strcmp(name, "CNT_HI") == 0) return (int)GTM_CNT_HI;
  return -1;
}

#ifdef __cplusplus
}
#endif
