// Checks the register map, side effects and error log of mg_regs over APB.
#include <cstdint>
#include <cstdio>

#include "../../../sw/mg_gtd_regs.h"
#include "Vmg_regs.h"
#include "verilated.h"

namespace {

Vmg_regs *top;
int passed = 0;
int failed = 0;

void check(bool ok, const char *what, uint32_t got, uint32_t want) {
  if (ok) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s: got 0x%08x, expected 0x%08x\n", what, got, want);
  }
}

void expect_eq(const char *what, uint32_t got, uint32_t want) { check(got == want, what, got, want); }

void clear_pulses() {
  top->fe_log_valid = 0;
  top->fe_cnt_event = 0;
  top->fe_cnt_reject = 0;
  top->fe_cnt_stale = 0;
  top->em_cnt_request = 0;
  top->em_cnt_accept = 0;
  top->em_cnt_stale_reject = 0;
  top->em_cnt_protocol = 0;
  top->em_cnt_dropped = 0;
  top->le_corrected = 0;
  top->le_uncorrectable = 0;
  top->au_cnt_scrub_list = 0;
  top->au_cnt_scrub_mismatch = 0;
}

void tick() {
  top->clk = 1;
  top->eval();
  top->clk = 0;
  top->eval();
}

// Setup cycle, leaving the first access cycle evaluated
void setup(bool write, uint32_t addr, uint32_t data) {
  top->apb_psel = 1;
  top->apb_penable = 0;
  top->apb_pwrite = write;
  top->apb_paddr = addr;
  top->apb_pwdata = data;
  top->eval();
  tick();
  clear_pulses();
  top->apb_penable = 1;
  top->eval();
}

// The second access cycle, in which the transfer completes
void complete(uint32_t *rdata, bool *error) {
  check(!top->apb_pready, "pready low in the first access cycle", top->apb_pready, 0);
  check(!top->apb_pslverr, "pslverr low in the first access cycle", top->apb_pslverr, 0);
  tick();
  check(top->apb_pready, "pready high in the second access cycle", top->apb_pready, 1);
  if (rdata) *rdata = top->apb_prdata;
  if (error) *error = top->apb_pslverr;
  tick();
  top->apb_psel = 0;
  top->apb_penable = 0;
  top->eval();
}

// One APB transfer, setup then two access cycles. Returns the read data.
uint32_t apb(bool write, uint32_t addr, uint32_t data, bool *error) {
  uint32_t rdata = 0;
  setup(write, addr, data);
  complete(&rdata, error);
  return rdata;
}

uint32_t rd(uint32_t addr) {
  bool error = false;
  uint32_t value = apb(false, addr, 0, &error);
  check(!error, "no error on a mapped read", addr, 0);
  return value;
}

void wr(uint32_t addr, uint32_t data) { apb(true, addr, data, nullptr); }

void pulse(unsigned char *signal) {
  *signal = 1;
  top->eval();
  tick();
  *signal = 0;
  top->eval();
}

void log_entry(uint32_t code, uint32_t index) {
  top->fe_log_valid = 1;
  top->fe_log_code = code;
  top->fe_log_opcode = 4;
  top->fe_log_class = 2;
  top->fe_log_session = 5;
  top->fe_log_gen = 0xA5;
  top->fe_log_handle = 0x1234;
  top->fe_log_date = 0xBEEF;
  top->fe_log_index = index;
  top->eval();
  tick();
  top->fe_log_valid = 0;
  top->eval();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  top = new Vmg_regs;
  clear_pulses();
  top->apb_psel = 0;
  top->apb_penable = 0;
  top->ss_open = 0xFF;
  top->ss_pool_free = 24;
  top->ss_date = 0;
  top->te_cur = 0;
  top->te_now_tick = 0;
  top->rst_n = 0;
  top->clk = 0;
  top->eval();
  tick();
  top->rst_n = 1;
  top->eval();
  tick();

  // reset values
  expect_eq("ID", rd(MG_GTD_ID), MG_GTD_ID_VALUE);
  expect_eq("VERSION", rd(MG_GTD_VERSION), MG_GTD_VERSION_VALUE);
  expect_eq("CTRL reset", rd(MG_GTD_CTRL), 0);
  expect_eq("STATUS reset", rd(MG_GTD_STATUS), 0);
  expect_eq("IRQ_STATUS reset", rd(MG_GTD_IRQ_STATUS), 0);
  expect_eq("IRQ_ENABLE reset", rd(MG_GTD_IRQ_ENABLE), 0);
  expect_eq("BUCKETS reset", rd(MG_GTD_BUCKETS), 0xFF);
  expect_eq("SCRUB_INTERVAL reset", rd(MG_GTD_SCRUB_INTERVAL), 64);
  expect_eq("POOL reset", rd(MG_GTD_POOL), 24);
  for (uint32_t addr = MG_GTD_CNT_EVENTS; addr <= MG_GTD_SKID_HIGH_WATER; addr += 4)
    expect_eq("counter reset", rd(addr), 0);
  expect_eq("ERRLOG_LEVEL reset", rd(MG_GTD_ERRLOG_LEVEL), 0);
  expect_eq("ERRLOG_INFO reset", rd(MG_GTD_ERRLOG_INFO), 0);
  expect_eq("irq reset", top->irq, 0);

  // unmapped addresses and read-only writes
  const uint32_t unmapped[] = {0x078, 0x07C, 0x094, 0x0FC, 0x001, 0x00A, 0xFFC};
  for (uint32_t addr : unmapped) {
    bool error = false;
    apb(false, addr, 0, &error);
    check(error, "PSLVERR on an unmapped read", addr, 1);
    apb(true, addr, 0xFFFFFFFF, &error);
    check(error, "PSLVERR on an unmapped write", addr, 1);
  }
  wr(MG_GTD_ID, 0);
  expect_eq("ID ignores writes", rd(MG_GTD_ID), MG_GTD_ID_VALUE);
  wr(MG_GTD_CNT_EVENTS, 5);
  expect_eq("counter ignores writes", rd(MG_GTD_CNT_EVENTS), 0);

  // live status inputs
  top->au_init_done = 1;
  top->te_catching_up = 1;
  top->te_cur = 0xABC12345678ull;
  top->te_now_tick = 0x00987654321ull;
  top->em_win_level = 33;
  top->em_due_unretired = 129;
  top->fe_skid_level = 16;
  top->au_fault_info = 0xCAFEF00D;
  expect_eq("STATUS init", rd(MG_GTD_STATUS), MG_GTD_STATUS_INIT_DONE | MG_GTD_STATUS_CATCHING_UP);
  expect_eq("CUR_TICK_LO", rd(MG_GTD_CUR_TICK_LO), 0xC12345678u & 0xFFFFFFFF);
  expect_eq("CUR_TICK_HI", rd(MG_GTD_CUR_TICK_HI), 0xABC);
  expect_eq("NOW_TICK_LO", rd(MG_GTD_NOW_TICK_LO), 0x87654321);
  expect_eq("NOW_TICK_HI", rd(MG_GTD_NOW_TICK_HI), 0x009);
  expect_eq("LEVELS", rd(MG_GTD_LEVELS), (16u << 16) | (129u << 8) | 33u);
  expect_eq("FAULT_INFO", rd(MG_GTD_FAULT_INFO), 0xCAFEF00D);
  expect_eq("SKID_HIGH_WATER", rd(MG_GTD_SKID_HIGH_WATER), 16);
  top->fe_skid_level = 3;

  // DATE is writable until the first enable
  int date_writes = 0;
  top->apb_psel = 0;
  for (int pass = 0; pass < 2; pass++) {
    setup(true, MG_GTD_DATE, 0x1234 + pass);
    if (top->rg_date_we) {
      date_writes++;
      expect_eq("DATE write data", top->rg_date_wdata, 0x1234);
    }
    complete(nullptr, nullptr);
    expect_eq("DATE write is one cycle", top->rg_date_we, 0);
    tick();
    if (pass == 0) {
      wr(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE);
      wr(MG_GTD_CTRL, 0);
    }
  }
  expect_eq("DATE writes before enable only", date_writes, 1);
  top->ss_date = 0x4321;
  expect_eq("DATE reads the session date", rd(MG_GTD_DATE), 0x4321);

  // CTRL fields
  wr(MG_GTD_CTRL, 0xFFFFFFFF);
  expect_eq("CTRL write-one bits read 0", rd(MG_GTD_CTRL), MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_SCRUB_EN);
  expect_eq("rg_enable", top->rg_enable, 1);
  expect_eq("rg_scrub_en", top->rg_scrub_en, 1);
  expect_eq("STATUS enabled", rd(MG_GTD_STATUS) & MG_GTD_STATUS_ENABLED, MG_GTD_STATUS_ENABLED);
  wr(MG_GTD_SCRUB_INTERVAL, 0xFFFF1234);
  expect_eq("SCRUB_INTERVAL", rd(MG_GTD_SCRUB_INTERVAL), 0x1234);
  expect_eq("rg_scrub_interval", top->rg_scrub_interval, 0x1234);

  // REBUILD_REQ pulses only in FAULT
  int rebuild_pulses = 0;
  for (int pass = 0; pass < 2; pass++) {
    top->au_fault = pass;
    setup(true, MG_GTD_CTRL, MG_GTD_CTRL_REBUILD_REQ | MG_GTD_CTRL_ENABLE);
    tick();
    rebuild_pulses += top->rg_rebuild_req;
    tick();
    expect_eq("rebuild request is one cycle", top->rg_rebuild_req, 0);
    top->apb_psel = 0;
    top->apb_penable = 0;
    top->eval();
  }
  expect_eq("REBUILD_REQ pulses", rebuild_pulses, 1);

  // interrupts, set by events and cleared by writing 1
  expect_eq("FAULT raised", rd(MG_GTD_IRQ_STATUS), MG_GTD_IRQ_FAULT);
  pulse(&top->le_corrected);
  pulse(&top->em_cnt_protocol);
  pulse(&top->au_cnt_scrub_mismatch);
  top->au_rebuild_ready = 1;
  tick();
  uint32_t all = MG_GTD_IRQ_FAULT | MG_GTD_IRQ_CORRECTED | MG_GTD_IRQ_PROTOCOL |
                 MG_GTD_IRQ_SCRUB_MISMATCH | MG_GTD_IRQ_REBUILD_READY;
  expect_eq("IRQ_STATUS set", rd(MG_GTD_IRQ_STATUS), all);
  expect_eq("irq masked", top->irq, 0);
  wr(MG_GTD_IRQ_ENABLE, 0xFFFFFFFF);
  expect_eq("IRQ_ENABLE", rd(MG_GTD_IRQ_ENABLE), 0x7F);
  expect_eq("irq raised", top->irq, 1);
  wr(MG_GTD_IRQ_STATUS, all);
  expect_eq("IRQ_STATUS cleared", rd(MG_GTD_IRQ_STATUS), 0);
  tick();
  expect_eq("irq dropped", top->irq, 0);

  // irq agrees with IRQ_STATUS when a bit is set during the read
  for (int late = 0; late < 2; late++) {
    top->le_corrected = !late;
    setup(false, MG_GTD_IRQ_STATUS, 0);
    top->le_corrected = late;
    top->eval();
    tick();
    top->le_corrected = 0;
    top->eval();
    uint32_t status = top->apb_prdata;
    expect_eq(late ? "IRQ_STATUS set after the sample" : "IRQ_STATUS set before the sample", status,
              late ? 0 : MG_GTD_IRQ_CORRECTED);
    expect_eq("irq matches the IRQ_STATUS read", top->irq, status != 0);
    tick();
    top->apb_psel = 0;
    top->apb_penable = 0;
    top->eval();
    wr(MG_GTD_IRQ_STATUS, MG_GTD_IRQ_CORRECTED);
    tick();
  }
  top->au_fault = 0;
  top->au_rebuild_ready = 0;

  // counters
  wr(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_COUNTER_CLEAR);
  unsigned char *pulses[] = {&top->fe_cnt_event,        &top->fe_cnt_reject,     &top->fe_cnt_stale,
                             &top->em_cnt_request,      &top->em_cnt_accept,     &top->em_cnt_stale_reject,
                             &top->em_cnt_protocol,     &top->le_corrected,      &top->le_uncorrectable,
                             &top->em_cnt_dropped,      &top->au_cnt_scrub_list, &top->au_cnt_scrub_mismatch};
  for (int i = 0; i < 12; i++)
    for (int n = 0; n <= i; n++) pulse(pulses[i]);
  for (int i = 0; i < 12; i++) expect_eq("counter value", rd(MG_GTD_CNT_EVENTS + 4 * i), i + 1);
  wr(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_COUNTER_CLEAR);
  expect_eq("read right after a clear", rd(MG_GTD_CNT_EVENTS), 0);
  wr(MG_GTD_CTRL, MG_GTD_CTRL_ENABLE | MG_GTD_CTRL_COUNTER_CLEAR);
  expect_eq("CTRL after clear", rd(MG_GTD_CTRL), MG_GTD_CTRL_ENABLE);
  for (int i = 0; i < 12; i++) expect_eq("counter cleared", rd(MG_GTD_CNT_EVENTS + 4 * i), 0);
  expect_eq("SKID_HIGH_WATER after clear", rd(MG_GTD_SKID_HIGH_WATER), 3);

  // error log: fill, overflow, read and pop
  wr(MG_GTD_IRQ_STATUS, 0x7F);
  for (uint32_t i = 0; i < 18; i++) log_entry(1 + (i % 16), 1000 + i);
  expect_eq("ERRLOG_LEVEL full", rd(MG_GTD_ERRLOG_LEVEL), 16);
  expect_eq("CNT_ERRLOG_LOST", rd(MG_GTD_CNT_ERRLOG_LOST), 2);
  expect_eq("ERRLOG irq bits", rd(MG_GTD_IRQ_STATUS) & 0x6,
            MG_GTD_IRQ_ERRLOG | MG_GTD_IRQ_ERRLOG_LOST);
  for (uint32_t i = 0; i < 16; i++) {
    uint32_t info = rd(MG_GTD_ERRLOG_INFO);
    expect_eq("ERRLOG valid", info & MG_GTD_ERRLOG_VALID, MG_GTD_ERRLOG_VALID);
    expect_eq("ERRLOG code", MG_GTD_ERRLOG_CODE(info), 1 + i);
    expect_eq("ERRLOG opcode", MG_GTD_ERRLOG_OPCODE(info), 4);
    expect_eq("ERRLOG class", MG_GTD_ERRLOG_CLASS(info), 2);
    expect_eq("ERRLOG session", MG_GTD_ERRLOG_SESSION(info), 5);
    expect_eq("ERRLOG gen", MG_GTD_ERRLOG_GEN(info), 0xA5);
    expect_eq("ERRLOG reserved", info & 0x60F0C800u, 0);
    uint32_t order = rd(MG_GTD_ERRLOG_ORDER);
    expect_eq("ERRLOG date", MG_GTD_ERRLOG_DATE(order), 0xBEEF);
    expect_eq("ERRLOG handle", MG_GTD_ERRLOG_HANDLE(order), 0x1234);
    expect_eq("ERRLOG_INDEX", rd(MG_GTD_ERRLOG_INDEX), 1000 + i);
    wr(MG_GTD_ERRLOG_POP, 0);
  }
  expect_eq("ERRLOG empty", rd(MG_GTD_ERRLOG_LEVEL), 0);
  expect_eq("ERRLOG_INFO empty", rd(MG_GTD_ERRLOG_INFO), 0);
  wr(MG_GTD_ERRLOG_POP, 0);
  expect_eq("pop of an empty log", rd(MG_GTD_ERRLOG_LEVEL), 0);
  expect_eq("ERRLOG_POP reads 0", rd(MG_GTD_ERRLOG_POP), 0);

  top->final();
  delete top;
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
