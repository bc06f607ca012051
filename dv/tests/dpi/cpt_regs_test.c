/* Register map test, written against the software header only */
#include <stdint.h>
#include <stdio.h>

#include "svdpi.h"
#include "../../../include/cpt_regs.h"

#ifdef VERILATOR
#include <pthread.h>
#endif

#ifdef __cplusplus
extern "C" {
#endif

int cpt_regs_test(int *result);

#ifndef VERILATOR
/* Exported from tb_cpt_regs_dpi */
extern int apb_write(int addr, int data, int strb, int *slverr);
extern int apb_read(int addr, int *data, int *slverr);
extern int tb_wait_cycles(int cycles);
extern int tb_capture_pulse(void);
extern int tb_last_waits(void);
extern int tb_irq_level(void);
extern int tb_patch_enable(void);
extern int tb_ecc_enable(void);
#else
void cpt_regs_bridge_start(int patch, int ecc);
void cpt_regs_bridge_poll(int *kind, int *addr, int *data, int *strobe);
void cpt_regs_bridge_reply(int data, int slverr, int waits, int irq);
void cpt_regs_bridge_finish(void);
#endif

#ifdef __cplusplus
}
#endif

static int failures;
static int checks;
static unsigned patch_enable;
static unsigned ecc_enable;
static unsigned num_lanes;
static unsigned num_bits;

struct reg_rw {
  const char *name;
  uint32_t offset;
  uint32_t reset;
  uint32_t mask;
};

/* Every RW register but CTRL, CMD and PARAM */
static const struct reg_rw rw_regs[] = {
  {"IRQ_ENABLE", CPT_REG_IRQ_ENABLE, CPT_IRQ_ENABLE_RESET, CPT_IRQ_ENABLE_READ_MASK},
  {"RETRY_LIMIT", CPT_REG_RETRY_LIMIT, CPT_RETRY_LIMIT_RESET, CPT_RETRY_LIMIT_READ_MASK},
  {"ERR_LIMIT", CPT_REG_ERR_LIMIT, CPT_ERR_LIMIT_RESET, CPT_ERR_LIMIT_READ_MASK},
  {"CFC_TIMEOUT", CPT_REG_CFC_TIMEOUT, CPT_CFC_TIMEOUT_RESET, CPT_CFC_TIMEOUT_READ_MASK},
  {"WAIT_LIMIT", CPT_REG_WAIT_LIMIT, CPT_WAIT_LIMIT_RESET, CPT_WAIT_LIMIT_READ_MASK},
  {"TRACK_INTERVAL", CPT_REG_TRACK_INTERVAL, CPT_TRACK_INTERVAL_RESET,
   CPT_TRACK_INTERVAL_READ_MASK},
  {"TRACK_GRANT_BOUND", CPT_REG_TRACK_GRANT_BOUND, CPT_TRACK_GRANT_BOUND_RESET,
   CPT_TRACK_GRANT_BOUND_READ_MASK},
  {"TRACK_PROBE_BURSTS", CPT_REG_TRACK_PROBE_BURSTS, CPT_TRACK_PROBE_BURSTS_RESET,
   CPT_TRACK_PROBE_BURSTS_READ_MASK},
  {"TRACK_HYSTERESIS", CPT_REG_TRACK_HYSTERESIS, CPT_TRACK_HYSTERESIS_RESET,
   CPT_TRACK_HYSTERESIS_READ_MASK},
  {"T_RCD", CPT_REG_T_RCD, CPT_T_RCD_RESET, CPT_T_RCD_READ_MASK},
  {"T_RP", CPT_REG_T_RP, CPT_T_RP_RESET, CPT_T_RP_READ_MASK},
  {"T_RAS", CPT_REG_T_RAS, CPT_T_RAS_RESET, CPT_T_RAS_READ_MASK},
  {"T_RFC", CPT_REG_T_RFC, CPT_T_RFC_RESET, CPT_T_RFC_READ_MASK},
  {"T_REFI", CPT_REG_T_REFI, CPT_T_REFI_RESET, CPT_T_REFI_READ_MASK},
  {"T_CCD_S", CPT_REG_T_CCD_S, CPT_T_CCD_S_RESET, CPT_T_CCD_S_READ_MASK},
  {"T_CCD_L", CPT_REG_T_CCD_L, CPT_T_CCD_L_RESET, CPT_T_CCD_L_READ_MASK},
  {"T_WTR_S", CPT_REG_T_WTR_S, CPT_T_WTR_S_RESET, CPT_T_WTR_S_READ_MASK},
  {"T_WTR_L", CPT_REG_T_WTR_L, CPT_T_WTR_L_RESET, CPT_T_WTR_L_READ_MASK},
  {"T_RTW", CPT_REG_T_RTW, CPT_T_RTW_RESET, CPT_T_RTW_READ_MASK},
  {"T_RTP", CPT_REG_T_RTP, CPT_T_RTP_RESET, CPT_T_RTP_READ_MASK},
  {"T_WR", CPT_REG_T_WR, CPT_T_WR_RESET, CPT_T_WR_READ_MASK},
  {"T_MOD", CPT_REG_T_MOD, CPT_T_MOD_RESET, CPT_T_MOD_READ_MASK},
  {"T_MRD", CPT_REG_T_MRD, CPT_T_MRD_RESET, CPT_T_MRD_READ_MASK},
  {"T_WLMRD", CPT_REG_T_WLMRD, CPT_T_WLMRD_RESET, CPT_T_WLMRD_READ_MASK},
  {"T_WLO", CPT_REG_T_WLO, CPT_T_WLO_RESET, CPT_T_WLO_READ_MASK},
  {"SETTLE", CPT_REG_SETTLE, CPT_SETTLE_RESET, CPT_SETTLE_READ_MASK},
  {"CMD_PHASE", CPT_REG_CMD_PHASE, CPT_CMD_PHASE_RESET, CPT_CMD_PHASE_READ_MASK},
  {"REF_OWED_LIMIT", CPT_REG_REF_OWED_LIMIT, CPT_REF_OWED_LIMIT_RESET,
   CPT_REF_OWED_LIMIT_READ_MASK},
  {"CAPTURE_TIMEOUT", CPT_REG_CAPTURE_TIMEOUT, CPT_CAPTURE_TIMEOUT_RESET,
   CPT_CAPTURE_TIMEOUT_READ_MASK},
  {"TRAIN_ROW", CPT_REG_TRAIN_ROW, CPT_TRAIN_ROW_RESET, CPT_TRAIN_ROW_READ_MASK},
  {"TRAIN_BANK", CPT_REG_TRAIN_BANK, CPT_TRAIN_BANK_RESET, CPT_TRAIN_BANK_READ_MASK},
};

#define RW_COUNT (sizeof rw_regs / sizeof rw_regs[0])

/* Read-only registers of the fixed map, live codes and counters listed apart */
static const struct {
  const char *name;
  uint32_t offset;
} ro_regs[] = {
  {"ID", CPT_REG_ID},
  {"HWCFG", CPT_REG_HWCFG},
  {"STATUS", CPT_REG_STATUS},
  {"UCODE_IRQ", CPT_REG_UCODE_IRQ},
  {"TRACK_SKIP_COUNT", CPT_REG_TRACK_SKIP_COUNT},
  {"WIN_COUNT", CPT_REG_WIN_COUNT},
  {"WIN_LEN_MAX", CPT_REG_WIN_LEN_MAX},
  {"WIN_LEN_LAST", CPT_REG_WIN_LEN_LAST},
  {"ERR_FIRST", CPT_REG_ERR_FIRST},
  {"ERR_LAST", CPT_REG_ERR_LAST},
};

#define RO_COUNT (sizeof ro_regs / sizeof ro_regs[0])

static void fail(const char *what, uint32_t offset, uint32_t seen, uint32_t expected)
{
  failures++;
  printf("FAIL %s at 0x%04x: read 0x%08x, expected 0x%08x\n", what, (unsigned)offset,
         (unsigned)seen, (unsigned)expected);
  fflush(stdout);
}

static void note(const char *what, uint32_t offset, uint32_t value)
{
  printf("note %s at 0x%04x: 0x%08x\n", what, (unsigned)offset, (unsigned)value);
  fflush(stdout);
}

#ifndef VERILATOR

static int bus_read(uint32_t offset, uint32_t *data)
{
  int value = 0;
  int slverr = 0;
  apb_read((int)offset, &value, &slverr);
  *data = (uint32_t)value;
  return slverr;
}

static int bus_write_strobe(uint32_t offset, uint32_t data, unsigned strobe)
{
  int slverr = 0;
  apb_write((int)offset, (int)data, (int)strobe, &slverr);
  return slverr;
}

static void wait_cycles(int cycles)
{
  tb_wait_cycles(cycles);
}

static void capture_pulse(void)
{
  tb_capture_pulse();
}

static int last_waits(void)
{
  return tb_last_waits();
}

static int irq_level(void)
{
  return tb_irq_level();
}

#else

/* Verilator takes no timing control inside an exported task, so the test runs in
   its own thread and hands each bus step to the testbench, which polls for it.
   Only one side runs at a time. */
enum { STEP_READ = 1, STEP_WRITE, STEP_WAIT, STEP_CAPTURE, STEP_DONE };

static pthread_mutex_t bridge_lock = PTHREAD_MUTEX_INITIALIZER;
static pthread_cond_t bridge_wake = PTHREAD_COND_INITIALIZER;
static pthread_t bridge_thread;
static int step_posted;
static int reply_posted;
static int step_kind;
static int step_addr;
static int step_data;
static int step_strobe;
static int reply_data;
static int reply_slverr;
static int reply_waits;
static int reply_irq;
static int config_patch;
static int config_ecc;

static void bridge_step(int kind, int addr, int data, int strobe)
{
  pthread_mutex_lock(&bridge_lock);
  step_kind = kind;
  step_addr = addr;
  step_data = data;
  step_strobe = strobe;
  reply_posted = 0;
  step_posted = 1;
  pthread_cond_broadcast(&bridge_wake);
  if (kind != STEP_DONE) {
    while (!reply_posted) pthread_cond_wait(&bridge_wake, &bridge_lock);
  }
  pthread_mutex_unlock(&bridge_lock);
}

static void *bridge_main(void *unused)
{
  int result = 0;
  (void)unused;
  cpt_regs_test(&result);
  bridge_step(STEP_DONE, 0, result, 0);
  return NULL;
}

void cpt_regs_bridge_start(int patch, int ecc)
{
  config_patch = patch;
  config_ecc = ecc;
  step_posted = 0;
  pthread_create(&bridge_thread, NULL, bridge_main, NULL);
}

void cpt_regs_bridge_poll(int *kind, int *addr, int *data, int *strobe)
{
  pthread_mutex_lock(&bridge_lock);
  while (!step_posted) pthread_cond_wait(&bridge_wake, &bridge_lock);
  step_posted = 0;
  *kind = step_kind;
  *addr = step_addr;
  *data = step_data;
  *strobe = step_strobe;
  pthread_mutex_unlock(&bridge_lock);
}

void cpt_regs_bridge_reply(int data, int slverr, int waits, int irq)
{
  pthread_mutex_lock(&bridge_lock);
  reply_data = data;
  reply_slverr = slverr;
  reply_waits = waits;
  reply_irq = irq;
  reply_posted = 1;
  pthread_cond_broadcast(&bridge_wake);
  pthread_mutex_unlock(&bridge_lock);
}

void cpt_regs_bridge_finish(void)
{
  pthread_join(bridge_thread, NULL);
}

static int bus_read(uint32_t offset, uint32_t *data)
{
  bridge_step(STEP_READ, (int)offset, 0, 0);
  *data = (uint32_t)reply_data;
  return reply_slverr;
}

static int bus_write_strobe(uint32_t offset, uint32_t data, unsigned strobe)
{
  bridge_step(STEP_WRITE, (int)offset, (int)data, (int)strobe);
  return reply_slverr;
}

static void wait_cycles(int cycles)
{
  bridge_step(STEP_WAIT, 0, cycles, 0);
}

static void capture_pulse(void)
{
  bridge_step(STEP_CAPTURE, 0, 0, 0);
}

static int last_waits(void)
{
  return reply_waits;
}

static int irq_level(void)
{
  bridge_step(STEP_WAIT, 0, 0, 0);
  return reply_irq;
}

static int tb_patch_enable(void)
{
  return config_patch;
}

static int tb_ecc_enable(void)
{
  return config_ecc;
}

#endif

static int bus_write(uint32_t offset, uint32_t data)
{
  return bus_write_strobe(offset, data, 0xF);
}

/* Register accesses below the patch window take no wait states */
static void check_waits(uint32_t offset)
{
  int waits = last_waits();
  if (offset < CPT_PATCH_BASE && waits != 0) {
    fail("wait states on a register access", offset, (uint32_t)waits, 0);
  }
}

static uint32_t read_ok(const char *name, uint32_t offset)
{
  uint32_t value;
  checks++;
  if (bus_read(offset, &value)) {
    fail("PSLVERR on read", offset, 1, 0);
    printf("     register %s\n", name);
  }
  check_waits(offset);
  return value;
}

static void expect_read(const char *name, uint32_t offset, uint32_t expected)
{
  uint32_t value = read_ok(name, offset);
  if (value != expected) {
    fail(name, offset, value, expected);
  }
}

static void write_ok(const char *name, uint32_t offset, uint32_t data)
{
  checks++;
  if (bus_write(offset, data)) {
    fail("PSLVERR on write", offset, 1, 0);
    printf("     register %s, data 0x%08x\n", name, (unsigned)data);
  }
  check_waits(offset);
}

static void write_refused(const char *name, uint32_t offset, uint32_t data, unsigned strobe)
{
  checks++;
  if (!bus_write_strobe(offset, data, strobe)) {
    fail("write accepted, PSLVERR expected", offset, 0, 1);
    printf("     %s, data 0x%08x, strobe 0x%x\n", name, (unsigned)data, strobe);
  }
}

static void read_refused(const char *name, uint32_t offset)
{
  uint32_t value;
  checks++;
  if (!bus_read(offset, &value)) {
    fail("read accepted, PSLVERR expected", offset, 0, 1);
    printf("     %s\n", name);
  }
}

/* An address with no register refuses both directions */
static void expect_hole(const char *name, uint32_t offset)
{
  read_refused(name, offset);
  write_refused(name, offset, 0xFFFFFFFFu, 0xF);
}

static void test_identity(void)
{
  uint32_t expected;

  expect_read("ID", CPT_REG_ID, CPT_ID_VALUE);

  expected = (CPT_HWCFG_MINOR_VALUE << CPT_HWCFG_MINOR_SHIFT)
           | (CPT_HWCFG_MAJOR_VALUE << CPT_HWCFG_MAJOR_SHIFT)
           | (patch_enable ? CPT_HWCFG_PATCH_ENABLE : 0)
           | (ecc_enable ? CPT_HWCFG_ECC_ENABLE : 0)
           | (num_lanes << CPT_HWCFG_NUM_LANES_SHIFT);
  expect_read("HWCFG", CPT_REG_HWCFG, expected);
}

static void test_reset_values(void)
{
  unsigned i;
  uint32_t value;

  expect_read("CTRL", CPT_REG_CTRL, CPT_CTRL_RESET);
  expect_read("CMD", CPT_REG_CMD, CPT_CMD_RESET);
  for (i = 0; i < RW_COUNT; i++) {
    expect_read(rw_regs[i].name, rw_regs[i].offset, rw_regs[i].reset);
  }
  for (i = 0; i < CPT_NUM_PARAMS; i++) {
    expect_read("PARAM", CPT_REG_PARAM(i), CPT_PARAM_RESET);
  }

  expect_read("IRQ_STATUS", CPT_REG_IRQ_STATUS, 0);
  expect_read("UCODE_IRQ", CPT_REG_UCODE_IRQ, 0);
  expect_read("TRACK_SKIP_COUNT", CPT_REG_TRACK_SKIP_COUNT, 0);
  expect_read("WIN_COUNT", CPT_REG_WIN_COUNT, 0);
  note("WIN_LEN_MAX after reset", CPT_REG_WIN_LEN_MAX,
       read_ok("WIN_LEN_MAX", CPT_REG_WIN_LEN_MAX));
  note("WIN_LEN_LAST after reset", CPT_REG_WIN_LEN_LAST,
       read_ok("WIN_LEN_LAST", CPT_REG_WIN_LEN_LAST));

  /* Idle microcode: running, no window */
  value = read_ok("STATUS", CPT_REG_STATUS);
  note("STATUS after reset", CPT_REG_STATUS, value);
  if (value & (CPT_STATUS_HALTED | CPT_STATUS_WIN_HELD)) {
    fail("STATUS HALTED or WIN_HELD set after reset", CPT_REG_STATUS, value, 0);
  }

  for (i = CPT_ERR_FIRST_CLASS; i <= CPT_ERR_LAST_CLASS; i++) {
    expect_read("ERR_COUNT", CPT_REG_ERR_COUNT(i), 0);
  }
  value = read_ok("ERR_FIRST", CPT_REG_ERR_FIRST);
  if (value & CPT_ERR_LOGGED) fail("ERR_FIRST logged after reset", CPT_REG_ERR_FIRST, value, 0);
  value = read_ok("ERR_LAST", CPT_REG_ERR_LAST);
  if (value & CPT_ERR_LOGGED) fail("ERR_LAST logged after reset", CPT_REG_ERR_LAST, value, 0);

  /* PHY reset leaves every code at 0 */
  for (i = 0; i < num_bits; i++) {
    expect_read("RD_DQ", CPT_REG_RD_DQ(i), 0);
    expect_read("WR_DQ", CPT_REG_WR_DQ(i), 0);
  }
  for (i = 0; i < num_lanes; i++) {
    expect_read("WR_DQS", CPT_REG_WR_DQS(i), 0);
    expect_read("RD_GATE", CPT_REG_RD_GATE(i), 0);
    expect_read("RD_VREF", CPT_REG_RD_VREF(i), 0);
  }
}

static void test_rw_masks(void)
{
  unsigned i;

  for (i = 0; i < RW_COUNT; i++) {
    const struct reg_rw *reg = &rw_regs[i];
    write_ok(reg->name, reg->offset, 0xFFFFFFFFu);
    expect_read(reg->name, reg->offset, reg->mask);
    write_ok(reg->name, reg->offset, 0);
    expect_read(reg->name, reg->offset, 0);
    write_ok(reg->name, reg->offset, 0xA5A5A5A5u);
    expect_read(reg->name, reg->offset, 0xA5A5A5A5u & reg->mask);
    write_ok(reg->name, reg->offset, reg->reset);
    expect_read(reg->name, reg->offset, reg->reset);
  }

  /* Distinct values catch aliased offsets */
  for (i = 0; i < RW_COUNT; i++) {
    write_ok(rw_regs[i].name, rw_regs[i].offset, (i * 0x9E3779B9u + 1u));
  }
  for (i = 0; i < RW_COUNT; i++) {
    expect_read(rw_regs[i].name, rw_regs[i].offset, (i * 0x9E3779B9u + 1u) & rw_regs[i].mask);
  }
  for (i = 0; i < RW_COUNT; i++) {
    write_ok(rw_regs[i].name, rw_regs[i].offset, rw_regs[i].reset);
  }

  /* CTRL without ABORT, which would start the recovery path */
  write_ok("CTRL", CPT_REG_CTRL, ~CPT_CTRL_ABORT);
  expect_read("CTRL", CPT_REG_CTRL, CPT_CTRL_READ_MASK);
  write_ok("CTRL", CPT_REG_CTRL, 0);
  expect_read("CTRL", CPT_REG_CTRL, 0);
}

static void test_params(void)
{
  unsigned i;

  for (i = 0; i < CPT_NUM_PARAMS; i++) {
    write_ok("PARAM", CPT_REG_PARAM(i), 0xFFFFFFFFu);
    expect_read("PARAM", CPT_REG_PARAM(i), CPT_PARAM_READ_MASK);
    write_ok("PARAM", CPT_REG_PARAM(i), 0);
    expect_read("PARAM", CPT_REG_PARAM(i), 0);
  }
  for (i = 0; i < CPT_NUM_PARAMS; i++) {
    write_ok("PARAM", CPT_REG_PARAM(i), 0x01010101u * (i + 1) ^ (1u << (i + 16)));
  }
  for (i = 0; i < CPT_NUM_PARAMS; i++) {
    expect_read("PARAM", CPT_REG_PARAM(i), 0x01010101u * (i + 1) ^ (1u << (i + 16)));
  }

  /* Refused writes change nothing */
  write_refused("PARAM0 strobe 0x0", CPT_REG_PARAM(0), 0xDEADBEEFu, 0x0);
  write_refused("PARAM0 strobe 0x1", CPT_REG_PARAM(0), 0xDEADBEEFu, 0x1);
  write_refused("PARAM0 strobe 0x7", CPT_REG_PARAM(0), 0xDEADBEEFu, 0x7);
  write_refused("PARAM0 strobe 0x8", CPT_REG_PARAM(0), 0xDEADBEEFu, 0x8);
  write_refused("PARAM0 strobe 0xE", CPT_REG_PARAM(0), 0xDEADBEEFu, 0xE);
  write_refused("PARAM0 + 1", CPT_REG_PARAM(0) + 1u, 0xDEADBEEFu, 0xF);
  write_refused("PARAM1 + 2", CPT_REG_PARAM(1) + 2u, 0xDEADBEEFu, 0xF);
  write_refused("PARAM1 + 3", CPT_REG_PARAM(1) + 3u, 0xDEADBEEFu, 0xF);
  expect_read("PARAM0 after refused writes", CPT_REG_PARAM(0), 0x01010101u ^ (1u << 16));
  expect_read("PARAM1 after refused writes", CPT_REG_PARAM(1), 0x02020202u ^ (1u << 17));

  for (i = 0; i < CPT_NUM_PARAMS; i++) {
    write_ok("PARAM", CPT_REG_PARAM(i), 0);
  }
}

static void test_read_only(void)
{
  unsigned i;
  uint32_t before;

  for (i = 0; i < RO_COUNT; i++) {
    before = read_ok(ro_regs[i].name, ro_regs[i].offset);
    write_refused(ro_regs[i].name, ro_regs[i].offset, ~before, 0xF);
    expect_read(ro_regs[i].name, ro_regs[i].offset, before);
  }
  for (i = CPT_ERR_FIRST_CLASS; i <= CPT_ERR_LAST_CLASS; i++) {
    write_refused("ERR_COUNT", CPT_REG_ERR_COUNT(i), 0xFFFFFFFFu, 0xF);
    expect_read("ERR_COUNT", CPT_REG_ERR_COUNT(i), 0);
  }
  for (i = 0; i < num_bits; i++) {
    write_refused("RD_DQ", CPT_REG_RD_DQ(i), CPT_CODE_MASK, 0xF);
    write_refused("WR_DQ", CPT_REG_WR_DQ(i), CPT_CODE_MASK, 0xF);
  }
  for (i = 0; i < num_lanes; i++) {
    write_refused("WR_DQS", CPT_REG_WR_DQS(i), CPT_CODE_MASK, 0xF);
    write_refused("RD_GATE", CPT_REG_RD_GATE(i), CPT_CODE_MASK, 0xF);
    write_refused("RD_VREF", CPT_REG_RD_VREF(i), CPT_CODE_MASK, 0xF);
  }
  expect_read("RD_DQ", CPT_REG_RD_DQ(0), 0);
  expect_read("WR_DQ", CPT_REG_WR_DQ(num_bits - 1), 0);
  expect_read("WR_DQS", CPT_REG_WR_DQS(0), 0);
  expect_read("RD_GATE", CPT_REG_RD_GATE(num_lanes - 1), 0);
  expect_read("RD_VREF", CPT_REG_RD_VREF(0), 0);

  /* W1C: writing ones to clear causes never sets one */
  write_ok("IRQ_STATUS", CPT_REG_IRQ_STATUS, 0xFFFFFFFFu);
  expect_read("IRQ_STATUS", CPT_REG_IRQ_STATUS, 0);
}

static void test_holes(void)
{
  static const uint32_t holes[] = {
    0x050, 0x060, 0x07C, 0x0D8, 0x0E0, 0x0FC, 0x140, 0x180, 0x1FC,
    0x248, 0x300, 0x3FC, 0x554, 0x558, 0x55C, 0x574, 0x578, 0x57C, 0x594,
    0x598, 0x59C, 0x5A0, 0x600, 0x800, 0xFFC, 0x2400, 0x3000, 0x4000, 0x8000,
    0xC000, 0xFFFC,
  };
  static const uint32_t unaligned[] = {
    0x001, 0x002, 0x003, 0x009, 0x101, 0x402, 0x1003, 0x1801, 0x2001, 0x2002,
  };
  unsigned i;

  for (i = 0; i < sizeof holes / sizeof holes[0]; i++) {
    expect_hole("undefined address", holes[i]);
  }
  for (i = 0; i < sizeof unaligned / sizeof unaligned[0]; i++) {
    read_refused("unaligned read", unaligned[i]);
    write_refused("unaligned write", unaligned[i], 0, 0xF);
  }

  /* Bits and lanes above the build */
  for (i = num_bits; i < CPT_MAX_BITS; i++) {
    expect_hole("RD_DQ above the build", CPT_REG_RD_DQ(i));
    expect_hole("WR_DQ above the build", CPT_REG_WR_DQ(i));
  }
  for (i = num_lanes; i < CPT_MAX_LANES; i++) {
    expect_hole("WR_DQS above the build", CPT_REG_WR_DQS(i));
    expect_hole("RD_GATE above the build", CPT_REG_RD_GATE(i));
    expect_hole("RD_VREF above the build", CPT_REG_RD_VREF(i));
  }

  /* The error counters have no class 0 or classes above 12 defined */
  for (i = 0; i < 16; i++) {
    uint32_t value;
    int slverr;
    if (i >= CPT_ERR_FIRST_CLASS && i <= CPT_ERR_LAST_CLASS) continue;
    slverr = bus_read(CPT_REG_ERR_COUNT(i), &value);
    printf("note ERR_COUNT[%u] at 0x%04x: PSLVERR %d, data 0x%08x\n", i,
           (unsigned)CPT_REG_ERR_COUNT(i), slverr, (unsigned)value);
  }

  if (patch_enable) {
    expect_hole("patch window gap", 0x1020);
    expect_hole("patch window gap", 0x10FC);
    expect_hole("patch window gap", CPT_PATCH_CAM_LO(CPT_PATCH_CAM_ENTRIES));
    expect_hole("patch window gap", 0x17FC);
  } else {
    static const uint32_t gaps[] = {0x1020, 0x10FC, 0x1180, 0x17FC};
    for (i = 0; i < sizeof gaps / sizeof gaps[0]; i++) {
      uint32_t value;
      int slverr = bus_read(gaps[i], &value);
      printf("note patch window gap without the patch manager at 0x%04x: PSLVERR %d, data "
             "0x%08x\n", (unsigned)gaps[i], slverr, (unsigned)value);
      write_refused("patch window gap write", gaps[i], 0, 0xF);
    }
  }
}

static void test_patch_present(void)
{
  static const uint32_t header[] = {CPT_PATCH_VERSION, CPT_PATCH_ROM_ID, CPT_PATCH_CRC};
  static const uint32_t image_words[] = {0, 1, 2, 100, 255, 256, 510, 511};
  uint32_t status;
  uint32_t ctrl;
  unsigned i;

  status = read_ok("PATCH_STATUS", CPT_PATCH_STATUS);
  note("PATCH_STATUS after reset", CPT_PATCH_STATUS, status);
  if ((status & CPT_PATCH_STATUS_STATE_MASK) != CPT_PATCH_STATE_IDLE) {
    fail("PATCH_STATUS state after reset", CPT_PATCH_STATUS, status, CPT_PATCH_STATE_IDLE);
  }
  if (status & (CPT_PATCH_STATUS_REJECT_MASK | CPT_PATCH_STATUS_FALLBACK |
                CPT_PATCH_STATUS_SHADOW_LOCKED)) {
    fail("PATCH_STATUS reject, fallback or lock after reset", CPT_PATCH_STATUS, status, 0);
  }
  if (status & 0xFFFFF000u) {
    fail("PATCH_STATUS bits above the fields", CPT_PATCH_STATUS, status, status & 0xFFFu);
  }
  ctrl = read_ok("PATCH_CTRL", CPT_PATCH_CTRL);
  note("PATCH_CTRL after reset", CPT_PATCH_CTRL, ctrl);
  if (!(ctrl & CPT_PATCH_CTRL_REDIRECT_OFF) != !!(status & CPT_PATCH_STATUS_REDIRECT_ENABLED)) {
    fail("PATCH_CTRL.REDIRECT_OFF disagrees with PATCH_STATUS redirects enabled",
         CPT_PATCH_CTRL, ctrl, status);
  }
  expect_read("PATCH_ACTIVE_VERSION", CPT_PATCH_ACTIVE_VERSION, 0);
  note("PATCH_CRC_SEEN after reset", CPT_PATCH_CRC_SEEN,
       read_ok("PATCH_CRC_SEEN", CPT_PATCH_CRC_SEEN));
  note("PATCH_VERSION after reset", CPT_PATCH_VERSION, read_ok("PATCH_VERSION", CPT_PATCH_VERSION));
  note("PATCH_ROM_ID after reset", CPT_PATCH_ROM_ID, read_ok("PATCH_ROM_ID", CPT_PATCH_ROM_ID));
  note("PATCH_WORDS after reset", CPT_PATCH_WORDS, read_ok("PATCH_WORDS", CPT_PATCH_WORDS));
  note("PATCH_CRC after reset", CPT_PATCH_CRC, read_ok("PATCH_CRC", CPT_PATCH_CRC));

  /* Read-only registers of the window */
  write_refused("PATCH_STATUS", CPT_PATCH_STATUS, 0xFFFFFFFFu, 0xF);
  write_refused("PATCH_ACTIVE_VERSION", CPT_PATCH_ACTIVE_VERSION, 0xFFFFFFFFu, 0xF);
  write_refused("PATCH_CRC_SEEN", CPT_PATCH_CRC_SEEN, 0xFFFFFFFFu, 0xF);
  expect_read("PATCH_STATUS", CPT_PATCH_STATUS, status);
  expect_read("PATCH_ACTIVE_VERSION", CPT_PATCH_ACTIVE_VERSION, 0);

  /* Shadow header */
  for (i = 0; i < sizeof header / sizeof header[0]; i++) {
    write_ok("patch header", header[i], 0xFFFFFFFFu);
    expect_read("patch header", header[i], 0xFFFFFFFFu);
    write_ok("patch header", header[i], 0x12345678u + i);
    expect_read("patch header", header[i], 0x12345678u + i);
  }
  write_ok("PATCH_WORDS", CPT_PATCH_WORDS, CPT_PATCH_WORDS_MAX);
  expect_read("PATCH_WORDS", CPT_PATCH_WORDS, CPT_PATCH_WORDS_MAX);
  write_ok("PATCH_WORDS", CPT_PATCH_WORDS, CPT_PATCH_WORDS_MIN);
  expect_read("PATCH_WORDS", CPT_PATCH_WORDS, CPT_PATCH_WORDS_MIN);
  write_ok("PATCH_WORDS", CPT_PATCH_WORDS, 0xFFFFFFFFu);
  note("PATCH_WORDS after writing all ones", CPT_PATCH_WORDS,
       read_ok("PATCH_WORDS", CPT_PATCH_WORDS));
  write_refused("PATCH_WORDS strobe 0x3", CPT_PATCH_WORDS, 0, 0x3);
  write_ok("PATCH_WORDS", CPT_PATCH_WORDS, 300);
  expect_read("PATCH_WORDS", CPT_PATCH_WORDS, 300);
  for (i = 0; i < sizeof header / sizeof header[0]; i++) {
    expect_read("patch header", header[i], 0x12345678u + i);
  }

  /* Shadow CAM */
  for (i = 0; i < CPT_PATCH_CAM_ENTRIES; i++) {
    write_ok("CAM_LO", CPT_PATCH_CAM_LO(i), 0xFFFFFFFFu);
    expect_read("CAM_LO", CPT_PATCH_CAM_LO(i), CPT_CAM_LO_READ_MASK);
    write_ok("CAM_HI", CPT_PATCH_CAM_HI(i), 0xFFFFFFFFu);
    expect_read("CAM_HI", CPT_PATCH_CAM_HI(i), CPT_CAM_HI_READ_MASK);
  }
  for (i = 0; i < CPT_PATCH_CAM_ENTRIES; i++) {
    write_ok("CAM_LO", CPT_PATCH_CAM_LO(i), 0x00013579u * (i + 1));
    write_ok("CAM_HI", CPT_PATCH_CAM_HI(i), 0x00B00B1Eu ^ (i << 9));
  }
  for (i = 0; i < CPT_PATCH_CAM_ENTRIES; i++) {
    expect_read("CAM_LO", CPT_PATCH_CAM_LO(i), (0x00013579u * (i + 1)) & CPT_CAM_LO_READ_MASK);
    expect_read("CAM_HI", CPT_PATCH_CAM_HI(i), (0x00B00B1Eu ^ (i << 9)) & CPT_CAM_HI_READ_MASK);
  }

  /* Shadow image */
  for (i = 0; i < sizeof image_words / sizeof image_words[0]; i++) {
    write_ok("IMAGE", CPT_PATCH_IMAGE(image_words[i]), 0xC0DE0000u | image_words[i]);
  }
  for (i = 0; i < sizeof image_words / sizeof image_words[0]; i++) {
    expect_read("IMAGE", CPT_PATCH_IMAGE(image_words[i]), 0xC0DE0000u | image_words[i]);
  }
  write_ok("IMAGE", CPT_PATCH_IMAGE(7), 0xFFFFFFFFu);
  expect_read("IMAGE", CPT_PATCH_IMAGE(7), 0xFFFFFFFFu);

  /* Nothing above moved the manager */
  expect_read("PATCH_STATUS", CPT_PATCH_STATUS, status);

  for (i = 0; i < sizeof header / sizeof header[0]; i++) {
    write_ok("patch header", header[i], 0);
  }
  write_ok("PATCH_WORDS", CPT_PATCH_WORDS, 0);
  for (i = 0; i < CPT_PATCH_CAM_ENTRIES; i++) {
    write_ok("CAM_LO", CPT_PATCH_CAM_LO(i), 0);
    write_ok("CAM_HI", CPT_PATCH_CAM_HI(i), 0);
  }
}

static void test_patch_absent(void)
{
  static const struct {
    const char *name;
    uint32_t offset;
  } regs[] = {
    {"PATCH_CTRL", CPT_PATCH_CTRL},
    {"PATCH_STATUS", CPT_PATCH_STATUS},
    {"PATCH_VERSION", CPT_PATCH_VERSION},
    {"PATCH_ROM_ID", CPT_PATCH_ROM_ID},
    {"PATCH_WORDS", CPT_PATCH_WORDS},
    {"PATCH_CRC", CPT_PATCH_CRC},
    {"PATCH_ACTIVE_VERSION", CPT_PATCH_ACTIVE_VERSION},
    {"PATCH_CRC_SEEN", CPT_PATCH_CRC_SEEN},
    {"CAM_LO[0]", CPT_PATCH_CAM_LO(0)},
    {"CAM_HI[0]", CPT_PATCH_CAM_HI(0)},
    {"CAM_LO[15]", CPT_PATCH_CAM_LO(15)},
    {"CAM_HI[15]", CPT_PATCH_CAM_HI(15)},
    {"IMAGE[0]", CPT_PATCH_IMAGE(0)},
    {"IMAGE[511]", CPT_PATCH_IMAGE(511)},
  };
  unsigned i;

  for (i = 0; i < sizeof regs / sizeof regs[0]; i++) {
    expect_read(regs[i].name, regs[i].offset, 0);
    write_refused(regs[i].name, regs[i].offset, 0xFFFFFFFFu, 0xF);
    expect_read(regs[i].name, regs[i].offset, 0);
  }
  /* ACTIVATE must be refused as well, and leave nothing behind */
  write_refused("PATCH_CTRL activate", CPT_PATCH_CTRL, CPT_PATCH_CTRL_ACTIVATE, 0xF);
  wait_cycles(20);
  expect_read("PATCH_STATUS", CPT_PATCH_STATUS, 0);
  expect_read("IRQ_STATUS", CPT_REG_IRQ_STATUS, 0);
}

static void test_result_window(void)
{
  static const uint32_t words[] = {0, 1, 0x1E, 0x7F, 0x80, 0xF0, 0xFF};
  uint32_t before[sizeof words / sizeof words[0]];
  unsigned i;

  for (i = 0; i < sizeof words / sizeof words[0]; i++) {
    before[i] = read_ok("result word", CPT_RESULT(words[i]));
  }
  note("progress record", CPT_RESULT(CPT_RESULT_PROGRESS),
       before[5]);
  if (before[5] != 0) {
    fail("progress record with no job running", CPT_RESULT(CPT_RESULT_PROGRESS), before[5], 0);
  }
  for (i = 0; i < sizeof words / sizeof words[0]; i++) {
    write_refused("result window", CPT_RESULT(words[i]), ~before[i], 0xF);
  }
  for (i = 0; i < sizeof words / sizeof words[0]; i++) {
    expect_read("result word after refused write", CPT_RESULT(words[i]), before[i]);
  }
}

/* A capture with no command outstanding sets CAPTURE_ERR, which then clears by W1C */
static void test_irq(void)
{
  uint32_t status;
  int level;

  write_ok("IRQ_ENABLE", CPT_REG_IRQ_ENABLE, 0);
  capture_pulse();
  wait_cycles(200);

  status = read_ok("IRQ_STATUS", CPT_REG_IRQ_STATUS);
  note("IRQ_STATUS after a stray capture", CPT_REG_IRQ_STATUS, status);
  if (!(status & CPT_IRQ_CAPTURE_ERR)) {
    fail("IRQ_STATUS.CAPTURE_ERR after a stray capture", CPT_REG_IRQ_STATUS, status,
         status | CPT_IRQ_CAPTURE_ERR);
  }
  expect_read("ERR_COUNT[CAPTURE]", CPT_REG_ERR_COUNT(CPT_ERR_CAPTURE), 1);
  status = read_ok("ERR_FIRST", CPT_REG_ERR_FIRST);
  if ((status & (CPT_ERR_LOGGED | CPT_ERR_CLASS_MASK)) != (CPT_ERR_LOGGED | CPT_ERR_CAPTURE)) {
    fail("ERR_FIRST after a stray capture", CPT_REG_ERR_FIRST,
         status & (CPT_ERR_LOGGED | CPT_ERR_CLASS_MASK), CPT_ERR_LOGGED | CPT_ERR_CAPTURE);
  }
  note("STATUS after the capture error", CPT_REG_STATUS, read_ok("STATUS", CPT_REG_STATUS));
  note("UCODE_IRQ after the capture error", CPT_REG_UCODE_IRQ,
       read_ok("UCODE_IRQ", CPT_REG_UCODE_IRQ));

  status = read_ok("IRQ_STATUS", CPT_REG_IRQ_STATUS);
  level = irq_level();
  if (level != 0) fail("irq_o with every cause disabled", 0, (uint32_t)level, 0);

  write_ok("IRQ_ENABLE", CPT_REG_IRQ_ENABLE, CPT_IRQ_CAPTURE_ERR);
  wait_cycles(2);
  level = irq_level();
  if ((status & CPT_IRQ_CAPTURE_ERR) && level != 1) {
    fail("irq_o with CAPTURE_ERR set and enabled", 0, (uint32_t)level, 1);
  }

  /* Writing 0 or another cause's bit leaves it set */
  write_ok("IRQ_STATUS", CPT_REG_IRQ_STATUS, 0);
  write_ok("IRQ_STATUS", CPT_REG_IRQ_STATUS, CPT_IRQ_ALL & ~CPT_IRQ_CAPTURE_ERR & ~status);
  expect_read("IRQ_STATUS after clearing other bits", CPT_REG_IRQ_STATUS, status);

  write_ok("IRQ_STATUS", CPT_REG_IRQ_STATUS, CPT_IRQ_CAPTURE_ERR);
  expect_read("IRQ_STATUS after W1C", CPT_REG_IRQ_STATUS, status & ~CPT_IRQ_CAPTURE_ERR);
  wait_cycles(2);
  level = irq_level();
  if (level != 0) fail("irq_o after W1C of the only enabled cause", 0, (uint32_t)level, 0);

  write_ok("IRQ_STATUS", CPT_REG_IRQ_STATUS, 0xFFFFFFFFu);
  expect_read("IRQ_STATUS after clearing all", CPT_REG_IRQ_STATUS, 0);
  write_ok("IRQ_ENABLE", CPT_REG_IRQ_ENABLE, 0);
}

static void test_abort(void)
{
  uint32_t value;

  write_ok("CTRL", CPT_REG_CTRL, CPT_CTRL_ABORT);
  expect_read("CTRL after ABORT", CPT_REG_CTRL, 0);
  wait_cycles(2000);
  expect_read("CTRL after ABORT", CPT_REG_CTRL, 0);
  expect_read("ERR_COUNT[ABORT]", CPT_REG_ERR_COUNT(CPT_ERR_ABORT), 1);
  value = read_ok("ERR_LAST", CPT_REG_ERR_LAST);
  if ((value & (CPT_ERR_LOGGED | CPT_ERR_CLASS_MASK)) != (CPT_ERR_LOGGED | CPT_ERR_ABORT)) {
    fail("ERR_LAST after ABORT", CPT_REG_ERR_LAST, value & (CPT_ERR_LOGGED | CPT_ERR_CLASS_MASK),
         CPT_ERR_LOGGED | CPT_ERR_ABORT);
  }
  value = read_ok("STATUS", CPT_REG_STATUS);
  note("STATUS after ABORT with no job", CPT_REG_STATUS, value);
  if (value & CPT_STATUS_HALTED) fail("STATUS.HALTED after one ABORT", CPT_REG_STATUS, value, 0);
  note("UCODE_IRQ after ABORT with no job", CPT_REG_UCODE_IRQ,
       read_ok("UCODE_IRQ", CPT_REG_UCODE_IRQ));
  note("IRQ_STATUS after ABORT with no job", CPT_REG_IRQ_STATUS,
       read_ok("IRQ_STATUS", CPT_REG_IRQ_STATUS));
  note("progress record after ABORT", CPT_RESULT(CPT_RESULT_PROGRESS),
       read_ok("progress record", CPT_RESULT(CPT_RESULT_PROGRESS)));
}

int cpt_regs_test(int *result)
{
  failures = 0;
  checks = 0;
  patch_enable = tb_patch_enable() ? 1u : 0u;
  ecc_enable = tb_ecc_enable() ? 1u : 0u;
  num_lanes = ecc_enable ? CPT_MAX_LANES : CPT_MAX_LANES - 1u;
  num_bits = num_lanes * CPT_LANE_BITS;
  printf("regs_dpi: PatchEnable %u, EccEnable %u, %u lanes\n", patch_enable, ecc_enable,
         num_lanes);
  fflush(stdout);

  test_identity();
  test_reset_values();
  test_rw_masks();
  test_params();
  test_read_only();
  test_holes();
  if (patch_enable) {
    test_patch_present();
  } else {
    test_patch_absent();
  }
  test_result_window();
  test_irq();
  test_abort();

  printf("regs_dpi: %d checks, %d failures\n", checks, failures);
  fflush(stdout);
  *result = failures;
  return 0;
}
