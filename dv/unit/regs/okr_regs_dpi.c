#include <stdint.h>
#include <stdio.h>

#include "../../../sw/okr_regs.h"

/* Verilator compiles this file as C++. */
#ifdef __cplusplus
extern "C" {
#endif

enum access { ACCESS_RO, ACCESS_RW, ACCESS_W1C, ACCESS_WC, ACCESS_WO };

struct reg {
  char name[32];
  uint32_t addr;
  uint32_t reset;
  uint32_t mask; /* union of the header's fields */
  int access;
};

#define MAX_REGS 256

static struct reg regs[MAX_REGS];
static int num_regs;

static void add(const char *name, uint32_t addr, uint32_t reset, uint32_t mask, int access) {
  struct reg *r;
  if (num_regs >= MAX_REGS) return;
  r = &regs[num_regs++];
  snprintf(r->name, sizeof r->name, "%s", name);
  r->addr = addr;
  r->reset = reset;
  r->mask = mask;
  r->access = access;
}

static void add_port(int port) {
  char name[32];
  uint32_t n;

#define PORT_REG(reg, reset, mask, access)                                      \
  do {                                                                        \
    snprintf(name, sizeof name, "P%d_%s", port, #reg);                        \
    add(name, OKR_PORT_ADDR((uint32_t)port, OKR_PORT_##reg), reset, mask, access); \
  } while (0)

  PORT_REG(CTRL, 0x0000FF01u, OKR_PORT_CTRL_PORT_RESET_MASK | OKR_PORT_CTRL_LEGAL_VCS_MASK,
           ACCESS_RW);
  PORT_REG(DEST_LIMIT, 0x000FFFFFu, OKR_PORT_DEST_LIMIT_VALUE_MASK, ACCESS_RW);
  PORT_REG(DS_CREDITS, 0x00B80009u,
           OKR_PORT_DS_CREDITS_RESERVE_MASK | OKR_PORT_DS_CREDITS_SHARED_MASK, ACCESS_RW);
  PORT_REG(WDOG_TIMEOUT, 0x00000400u, OKR_PORT_TIMEOUT_VALUE_MASK, ACCESS_RW);
  PORT_REG(OPEN_TIMEOUT, 0x00000100u, OKR_PORT_TIMEOUT_VALUE_MASK, ACCESS_RW);
  PORT_REG(LEAK_TIMEOUT, 0x00001000u, OKR_PORT_TIMEOUT_VALUE_MASK, ACCESS_RW);
  PORT_REG(STATUS, 0u, 0u, ACCESS_RO);
  PORT_REG(BUF_STATUS, 0x01000000u, 0u, ACCESS_RO);
  PORT_REG(DRAIN_CLEAR, 0u, 0u, ACCESS_WO);
  PORT_REG(TX_CREDIT_STATUS, 0u, 0u, ACCESS_RO);
  PORT_REG(RX_PKTS, 0u, 0u, ACCESS_WC);
  PORT_REG(RX_FLITS, 0u, 0u, ACCESS_WC);
  PORT_REG(TX_PKTS, 0u, 0u, ACCESS_WC);
  PORT_REG(TX_FLITS, 0u, 0u, ACCESS_WC);
#undef PORT_REG

  for (n = 1; n <= OKR_NUM_CAUSES; n++) {
    snprintf(name, sizeof name, "P%d_COUNT_CAUSE%u", port, n);
    add(name, OKR_PORT_ADDR((uint32_t)port, OKR_PORT_COUNT_CAUSE(n)), 0u, 0u, ACCESS_WC);
  }
}

/* Register list of one configuration */
int okr_regs_build(int build, int rows, int cols) {
  char name[32];
  uint32_t i;
  uint32_t mask;

  num_regs = 0;
  add("ID", OKR_ID, 0x4F4B5210u, 0u, ACCESS_RO);
  add("BUILD", OKR_BUILD,
      ((uint32_t)build << OKR_BUILD_VARIANT_SHIFT) | ((uint32_t)rows << OKR_BUILD_NUM_ROWS_SHIFT) |
          ((uint32_t)cols << OKR_BUILD_NUM_COLS_SHIFT),
      0u, ACCESS_RO);
  add("TABLE_BANK", OKR_TABLE_BANK, 0u, OKR_TABLE_BANK_ACTIVE_MASK, ACCESS_RW);
  add("ROUTE_CTRL", OKR_ROUTE_CTRL, 0x00000001u,
      OKR_ROUTE_CTRL_ADAPTIVE_EN_MASK | OKR_ROUTE_CTRL_TERM_BITS_MASK |
          OKR_ROUTE_CTRL_SWITCH_BITS_MASK | OKR_ROUTE_CTRL_CLOS_LEVEL_MASK,
      ACCESS_RW);
  add("COORD", OKR_COORD, 0u, OKR_COORD_MY_GROUP_MASK | OKR_COORD_MY_SWITCH_MASK, ACCESS_RW);
  add("DF_BIAS", OKR_DF_BIAS, 0u, OKR_DF_BIAS_BIAS_MASK, ACCESS_RW);
  mask = 0u;
  for (i = 0; i < 4u; i++) mask |= OKR_CLOS_WEIGHTS_MASK(i);
  add("CLOS_WEIGHTS", OKR_CLOS_WEIGHTS, 0x01010101u, mask, ACCESS_RW);
  add("ECC_INJECT", OKR_ECC_INJECT, 0u, OKR_ECC_INJECT_MASK_MASK, ACCESS_RW);
  for (i = 0; i < OKR_NUM_CONG_THRESH; i++) {
    snprintf(name, sizeof name, "CONG_THRESH%u", i);
    add(name, OKR_CONG_THRESH(i), 32u * (i + 1u), OKR_CONG_THRESH_VALUE_MASK, ACCESS_RW);
  }
  add("IRQ_STATUS", OKR_IRQ_STATUS, 0u, 0u, ACCESS_W1C);
  add("IRQ_ENABLE", OKR_IRQ_ENABLE, 0u, OKR_IRQ_CAUSES_MASK | OKR_IRQ_LOG_LOST_MASK, ACCESS_RW);
  add("LOG_COUNT", OKR_LOG_COUNT, 0u, 0u, ACCESS_RO);
  add("LOG_DATA", OKR_LOG_DATA, 0u, 0u, ACCESS_RO);
  add("LOG_LOST", OKR_LOG_LOST, 0u, 0u, ACCESS_WC);
  for (i = 0; i < OKR_NUM_ROLES_REGS; i++) {
    uint32_t port;
    mask = 0u;
    for (port = 0; port < (uint32_t)(rows * cols); port++) {
      if (OKR_ROLES_REG(port) == OKR_ROLES(i)) mask |= OKR_ROLES_MASK(port);
    }
    snprintf(name, sizeof name, "ROLES%u", i);
    add(name, OKR_ROLES(i), 0u, mask, ACCESS_RW);
  }

  add_port(0);
  add_port(rows * cols - 1);
  return num_regs;
}

const char *okr_reg_name(int i) { return regs[i].name; }
unsigned okr_reg_addr(int i) { return regs[i].addr; }
unsigned okr_reg_reset(int i) { return regs[i].reset; }
unsigned okr_reg_mask(int i) { return regs[i].mask; }
int okr_reg_access(int i) { return regs[i].access; }

/* Header reset values against the documented ones */
int okr_header_reset_errors(void) {
  static const struct {
    const char *name;
    uint32_t header;
    uint32_t doc;
  } values[] = {
      {"OKR_ID_VALUE", OKR_ID_VALUE, 0x4F4B5210u},
      {"OKR_ID fields",
       (OKR_ID_VENDOR << OKR_ID_VENDOR_SHIFT) | (1u << OKR_ID_MAJOR_SHIFT) | (0u << OKR_ID_MINOR_SHIFT),
       0x4F4B5210u},
      {"OKR_ROUTE_CTRL_RESET", OKR_ROUTE_CTRL_RESET, 0x00000001u},
      {"OKR_CLOS_WEIGHTS_RESET", OKR_CLOS_WEIGHTS_RESET, 0x01010101u},
      {"OKR_CONG_THRESH_RESET(0)", OKR_CONG_THRESH_RESET(0u), 32u},
      {"OKR_CONG_THRESH_RESET(6)", OKR_CONG_THRESH_RESET(6u), 224u},
      {"OKR_PORT_CTRL_RESET", OKR_PORT_CTRL_RESET, 0x0000FF01u},
      {"OKR_PORT_DEST_LIMIT_RESET", OKR_PORT_DEST_LIMIT_RESET, 0x000FFFFFu},
      {"OKR_PORT_DS_CREDITS_RESET", OKR_PORT_DS_CREDITS_RESET, 0x00B80009u},
      {"OKR_PORT_WDOG_TIMEOUT_RESET", OKR_PORT_WDOG_TIMEOUT_RESET, 0x00000400u},
      {"OKR_PORT_OPEN_TIMEOUT_RESET", OKR_PORT_OPEN_TIMEOUT_RESET, 0x00000100u},
      {"OKR_PORT_LEAK_TIMEOUT_RESET", OKR_PORT_LEAK_TIMEOUT_RESET, 0x00001000u},
  };
  int errors = 0;
  unsigned i;
  for (i = 0; i < sizeof values / sizeof values[0]; i++) {
    if (values[i].header != values[i].doc) {
      printf("ERROR header %s is 0x%08x, the interface document gives 0x%08x\n", values[i].name,
             values[i].header, values[i].doc);
      errors++;
    }
  }
  return errors;
}

/* Header cause numbers by position */
unsigned okr_header_cause(int n) {
  static const uint32_t causes[] = {
      0u,
      OKR_CAUSE_HDR_CHECK,
      OKR_CAUSE_POISON,
      OKR_CAUSE_OVERLENGTH,
      OKR_CAUSE_TRUNCATION,
      OKR_CAUSE_BAD_VC,
      OKR_CAUSE_DEST_RANGE,
      OKR_CAUSE_FRAMING,
      OKR_CAUSE_LINK_DOWN,
      OKR_CAUSE_OVERRUN,
      OKR_CAUSE_UNKNOWN_DEST,
      OKR_CAUSE_TABLE_UNCORR,
      OKR_CAUSE_BAD_TURN,
      OKR_CAUSE_TABLE_CORR,
      OKR_CAUSE_EXCESS_CREDIT,
      OKR_CAUSE_DRAIN,
      OKR_CAUSE_TX_LINK_DOWN,
      OKR_CAUSE_TX_PORT_RESET,
      OKR_CAUSE_DOUBLE_ALLOC,
      OKR_CAUSE_DOUBLE_FREE,
      OKR_CAUSE_LEAK,
  };
  if (n < 0 || n >= (int)(sizeof causes / sizeof causes[0])) return 0xFFFFFFFFu;
  return causes[n];
}

unsigned okr_header_num_causes(void) { return OKR_NUM_CAUSES; }

/* Table entry addresses, 0 group, 1 switch, 2 terminal */
unsigned okr_table_addr(int table, unsigned index) {
  switch (table) {
    case 0: return OKR_TABLE_GROUP_ADDR(index);
    case 1: return OKR_TABLE_SWITCH_ADDR(index);
    default: return OKR_TABLE_TERM_ADDR(index);
  }
}

unsigned okr_table_entries(int table) {
  switch (table) {
    case 0: return OKR_TABLE_GROUP_ENTRIES;
    case 1: return OKR_TABLE_SWITCH_ENTRIES;
    default: return OKR_TABLE_TERM_ENTRIES;
  }
}

/* Codeword of an entry, SECDED check bits computed here from their masks */
unsigned okr_table_codeword(unsigned entry) {
  static const uint32_t check_masks[5] = {0x2D5Bu, 0x366Du, 0x078Eu, 0x07F0u, 0x3800u};
  uint32_t data = entry & OKR_ENTRY_DATA_MASK;
  uint32_t check = 0u;
  uint32_t code;
  uint32_t parity = 0u;
  int j;
  for (j = 0; j < 5; j++) {
    if (__builtin_parity(data & check_masks[j])) check |= 1u << j;
  }
  code = data | (check << OKR_CODEWORD_ECC_SHIFT);
  parity = (uint32_t)__builtin_parity(code);
  return code | (parity << (OKR_CODEWORD_ECC_SHIFT + 5u));
}

#ifdef __cplusplus
}
#endif
