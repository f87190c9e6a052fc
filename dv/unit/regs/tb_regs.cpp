#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <regex>
#include <random>
#include <string>
#include <vector>

#include "Vtb_regs.h"
#include "mpf_regs.h"
#include "verilated.h"

// register map, written from doc/registers.rst
namespace map {
constexpr uint32_t CTRL = 0x000;
constexpr uint32_t LIMITS = 0x004;
constexpr uint32_t THRESH = 0x008;
constexpr uint32_t REENABLE = 0x00c;
constexpr uint32_t STATUS = 0x010;
constexpr uint32_t ID = 0x014;
constexpr uint32_t CNT_BASE = 0x100;
constexpr uint32_t ID_VALUE = 0x4d500100;
constexpr int NUM_CNT = 45;
constexpr int USEFUL_L1 = 31;
constexpr int USEFUL_L2 = 32;
constexpr int SOURCES = 6;  // units driven by the testbench; mpf_acc is the seventh
}  // namespace map

// pf_id and request types
constexpr uint32_t LINK_BIT = 1u << 11;
constexpr int TYPE_PF_L2 = 0;
constexpr int TYPE_PF_L1 = 1;
constexpr int TYPE_VREAD = 2;

// accuracy monitor constants, from doc/interface.rst
constexpr uint32_t WINDOW_ISSUES = 16;
constexpr uint32_t SETTLE = 256;

static uint32_t clampu(uint32_t v, uint32_t lo, uint32_t hi) { return v < lo ? lo : (v > hi ? hi : v); }

// reference model of the registers, counters and accuracy monitor
struct AccEvents {
  bool issue = false;
  uint32_t issue_pf_id = 0;
  bool fb_l1 = false;
  uint32_t fb_l1_pf_id = 0;
  bool fb_l2 = false;
  uint32_t fb_l2_pf_id = 0;
};

struct LinkSlot {
  bool valid = false;
  uint32_t tag = 0;
  uint32_t issued = 0;
  uint32_t useful = 0;
  bool settling = false;
  uint64_t verdict_cycle = 0;  // last cycle whose feedback counts
  bool disabled = false;
  uint32_t timer = 0;
  uint32_t age = 0;  // epoch ends since taken, last issue or window start, up to 2
};

struct Model {
  // registers
  uint32_t enables, k_max, d, hop_limit, link_thresh, low, high, reenable;

  // counters: events wait in history until two cycles have passed
  std::array<uint32_t, map::NUM_CNT> visible{};
  std::deque<std::pair<uint64_t, std::array<uint32_t, map::NUM_CNT>>> history;

  // accuracy monitor
  AccEvents pending;  // arrived in the previous cycle
  std::array<LinkSlot, 64> table;
  uint32_t pointer;
  uint32_t epoch_issued, epoch_useful;
  uint32_t k_stored, d_stored;
  uint64_t now = 0;  // monitor update steps since reset
  uint64_t disables = 0, replacements = 0, epochs_low = 0, epochs_high = 0;
  uint64_t kept = 0, settle_issues = 0;

  void reset() {
    enables = 0x3f;
    k_max = 16;
    d = 4;
    hop_limit = 8;
    link_thresh = 2;
    low = 64;
    high = 160;
    reenable = 65535;
    visible.fill(0);
    history.clear();
    pending = AccEvents();
    for (auto &s : table) s = LinkSlot();
    pointer = 0;
    now = 0;
    epoch_issued = 0;
    epoch_useful = 0;
    k_stored = 16;
    d_stored = 16;
  }

  uint32_t k_limit() const { return std::min(k_stored, k_max); }
  uint32_t d_limit() const { return std::min(d_stored, d); }

  bool disabled(uint32_t pf_id) const {
    if (!(pf_id & LINK_BIT)) return false;
    for (auto &s : table)
      if (s.valid && s.disabled && s.tag == (pf_id & 0x7ff)) return true;
    return false;
  }

  uint32_t counter(int index, uint64_t cycle) {
    while (!history.empty() && history.front().first + 2 <= cycle) {
      for (int i = 0; i < map::NUM_CNT; i++) visible[i] += history.front().second[i];
      history.pop_front();
    }
    return visible[index];
  }

  // value and error of an access whose setup phase is in this cycle
  uint32_t read(uint32_t addr, bool write, uint32_t gen, uint32_t tgen, uint64_t cycle, bool &error) {
    bool rw = addr == map::CTRL || addr == map::LIMITS || addr == map::THRESH || addr == map::REENABLE;
    bool ro = addr == map::STATUS || addr == map::ID;
    bool cnt = addr >= map::CNT_BASE && addr < map::CNT_BASE + 4 * map::NUM_CNT && addr % 4 == 0;
    error = !(rw || ro || cnt) || (write && !rw);
    if (error || write) return 0;
    switch (addr) {
      case map::CTRL: return enables;
      case map::LIMITS: return k_max | d << 8 | hop_limit << 16;
      case map::THRESH: return link_thresh | low << 8 | high << 16;
      case map::REENABLE: return reenable;
      case map::STATUS: return k_limit() | d_limit() << 8 | gen << 16 | tgen << 24;
      case map::ID: return map::ID_VALUE;
      default: return counter((addr - map::CNT_BASE) / 4, cycle);
    }
  }

  // write completing in this cycle
  void write(uint32_t addr, uint32_t data, uint32_t strb) {
    auto merge = [&](uint32_t old, uint32_t mask) {
      uint32_t bytes = 0;
      for (int b = 0; b < 4; b++)
        if (strb >> b & 1) bytes |= 0xffu << (8 * b);
      return ((old & ~bytes) | (data & bytes)) & mask;
    };
    if (addr == map::CTRL) {
      enables = merge(enables, 0x3f);
      if ((strb & 2) && (data & 0x100)) {
        history.clear();
        visible.fill(0);
      }
    } else if (addr == map::LIMITS) {
      uint32_t v = merge(k_max | d << 8 | hop_limit << 16, 0x000f1f1f);
      k_max = clampu(v & 0x1f, 1, 16);
      d = clampu(v >> 8 & 0x1f, 1, 16);
      hop_limit = clampu(v >> 16 & 0xf, 1, 8);
    } else if (addr == map::THRESH) {
      uint32_t v = merge(link_thresh | low << 8 | high << 16, 0x00ffff1f);
      link_thresh = v & 0x1f;
      low = v >> 8 & 0xff;
      high = v >> 16 & 0xff;
    } else if (addr == map::REENABLE) {
      reenable = merge(reenable, 0xfffff);
    }
  }

  // events presented to the counters in this cycle
  void count(const std::array<uint32_t, map::NUM_CNT> &events, uint64_t cycle) {
    history.push_back({cycle, events});
  }

  // monitor update from the events that arrived one cycle earlier
  void acc_update() {
    const AccEvents &ev = pending;
    uint32_t issue_tag = ev.issue_pf_id & 0x7ff;
    bool link_issue = ev.issue && (ev.issue_pf_id & LINK_BIT);
    auto fb_hit = [&](const LinkSlot &s, bool v, uint32_t id) {
      return v && (id & LINK_BIT) && s.valid && s.tag == (id & 0x7ff);
    };

    int hit = -1;
    for (int i = 0; i < 64; i++)
      if (link_issue && table[i].valid && table[i].tag == issue_tag) hit = i;

    // a free entry first, else the next idle one: open, with two epoch ends
    // since it was taken, last issued or started its window
    bool epoch_end = ev.issue && epoch_issued == 511;
    int victim = -1;
    bool replaced = false;
    if (link_issue && hit < 0) {
      for (int i = 0; i < 64 && victim < 0; i++)
        if (!table[i].valid) victim = i;
      if (victim < 0) {
        for (int k = 0; k < 64 && victim < 0; k++) {
          int i = (pointer + k) % 64;
          if (!table[i].disabled && !table[i].settling && table[i].age == 2) victim = i;
        }
        replaced = victim >= 0;
      }
    }

    std::array<LinkSlot, 64> next = table;
    for (int i = 0; i < 64; i++) {
      LinkSlot &s = next[i];
      const LinkSlot &old = table[i];
      if (i == victim) {
        s = LinkSlot();
        s.valid = true;
        s.tag = issue_tag;
        s.issued = 1;
        continue;
      }
      if (!old.valid) continue;
      if (epoch_end && s.age < 2) s.age++;
      if (old.disabled) {
        if (old.timer <= 1) {
          s.disabled = false;
          s.timer = 0;
          s.issued = 0;
          s.useful = 0;
          s.age = 0;
        } else {
          s.timer = old.timer - 1;
        }
        continue;
      }
      uint32_t useful = old.useful + fb_hit(old, ev.fb_l1, ev.fb_l1_pf_id) + fb_hit(old, ev.fb_l2, ev.fb_l2_pf_id);
      useful = std::min(useful, 31u);
      if (old.settling) {
        // feedback counts up to the verdict, issues do not
        settle_issues += i == hit;
        s.useful = useful;
        if (now == old.verdict_cycle) {
          s.settling = false;
          s.issued = 0;
          s.useful = 0;
          if (useful < link_thresh) {
            s.disabled = true;
            s.timer = reenable;
            disables++;
          } else {
            kept++;
            s.age = 0;
          }
        }
        continue;
      }
      if (i == hit) {
        s.age = 0;
        if (old.issued + 1 == WINDOW_ISSUES) {
          // window closed, feedback of SETTLE more cycles still counts
          s.issued = 0;
          s.useful = useful;
          s.settling = true;
          s.verdict_cycle = now + SETTLE;
        } else {
          s.issued = old.issued + 1;
          s.useful = useful;
        }
      } else {
        s.useful = useful;
      }
    }
    table = next;
    now++;
    if (replaced) {
      pointer = (victim + 1) % 64;
      replacements++;
    }

    // epoch over 512 prefetch issues
    uint32_t useful = std::min(epoch_useful + ev.fb_l1 + ev.fb_l2, 1023u);
    uint32_t k = k_limit(), dl = d_limit();
    if (ev.issue && epoch_issued == 511) {
      // accuracy useful/512 against thresh/256
      if (useful * 256 < low * 512) {
        epochs_low++;
        k = std::max(k / 2, 1u);
        dl = std::max(dl / 2, 1u);
      } else if (useful * 256 > high * 512) {
        epochs_high++;
        k = std::min(k + 1, k_max);
        dl = std::min(dl + 1, d);
      }
      epoch_issued = 0;
      epoch_useful = 0;
    } else {
      epoch_issued += ev.issue;
      epoch_useful = useful;
    }
    k_stored = k;
    d_stored = dl;
  }
};

// testbench
struct Apb {
  bool write;
  uint32_t addr, data, strb;
  std::function<void(uint32_t, bool)> done;  // data read, error
  // filled at the setup phase
  uint32_t expect_data = 0;
  bool expect_error = false;
};

struct Bench {
  VerilatedContext *context;
  Vtb_regs *top;
  Model model;
  std::mt19937 rng{1};
  uint64_t cycle = 0;
  bool in_reset = true;

  // apb master
  std::deque<Apb> queue;
  enum { IDLE, SETUP, ACCESS } phase = IDLE;
  Apb current;

  // stimulus of the current cycle
  std::array<std::array<uint32_t, map::NUM_CNT>, map::SOURCES> inc{};
  AccEvents acc_in;
  int issue_type = TYPE_PF_L2;
  uint32_t query = 0;
  uint32_t gen = 0, tgen = 0;
  std::function<void()> stimulus;
  bool sampled_disabled = false;  // disable answer before the clock edge

  // results
  int passed = 0, failed = 0;
  int case_errors = 0;
  std::string first_error;

  Bench(VerilatedContext *c) : context(c), top(new Vtb_regs(c)) { model.reset(); }

  void error(const std::string &what) {
    if (case_errors++ == 0) first_error = what;
  }
  void expect(bool ok, const std::string &what) {
    if (!ok) error(what);
  }

  void drive() {
    top->rst_n = !in_reset;
    top->psel = phase != IDLE;
    top->penable = phase == ACCESS;
    top->pwrite = phase != IDLE && current.write;
    top->paddr = phase != IDLE ? current.addr : 0;
    top->pwdata = phase != IDLE ? current.data : 0;
    top->pstrb = phase != IDLE ? current.strb : 0;
    top->pprot = 0;
    top->gen = gen;
    top->tgen = tgen;
    uint32_t *ports[map::SOURCES] = {top->cnt_dep.data(), top->cnt_stride.data(), top->cnt_link.data(),
                                     top->cnt_chase.data(), top->cnt_xlat.data(), top->cnt_req.data()};
    for (int s = 0; s < map::SOURCES; s++) {
      for (int w = 0; w < (3 * map::NUM_CNT + 31) / 32; w++) ports[s][w] = 0;
      for (int i = 0; i < map::NUM_CNT; i++) {
        int bit = 3 * i;
        uint64_t v = uint64_t(inc[s][i] & 7) << (bit % 32);
        ports[s][bit / 32] |= uint32_t(v);
        if (bit % 32 > 29) ports[s][bit / 32 + 1] |= uint32_t(v >> 32);
      }
    }
    top->issue_valid = acc_in.issue;
    top->issue_type = issue_type;
    top->issue_pf_id = acc_in.issue_pf_id;
    top->fb_l1_valid = acc_in.fb_l1;
    top->fb_l1_pf_id = acc_in.fb_l1_pf_id;
    top->fb_l2_valid = acc_in.fb_l2;
    top->fb_l2_pf_id = acc_in.fb_l2_pf_id;
    top->dis_pf_id = query;
  }

  char buf[256];

  void check_outputs() {
    sampled_disabled = top->dis_disabled;
    if (in_reset) {
      expect(!top->pready, "PREADY high during reset");
      expect(!top->pslverr, "PSLVERR high during reset");
      return;
    }
    const Model &m = model;
    uint32_t enables = top->ctrl_enables;
    if (enables != m.enables || top->ctrl_k_max != m.k_max || top->ctrl_d != m.d ||
        top->ctrl_hop_limit != m.hop_limit || top->ctrl_link_thresh != m.link_thresh ||
        top->ctrl_low_thresh != m.low || top->ctrl_high_thresh != m.high || top->ctrl_reenable != m.reenable) {
      snprintf(buf, sizeof buf, "cycle %lu: control outputs differ from the register model", (unsigned long)cycle);
      error(buf);
    }
    if (top->k_limit != m.k_limit() || top->d_limit != m.d_limit()) {
      snprintf(buf, sizeof buf, "cycle %lu: K/D limit %u/%u, expected %u/%u", (unsigned long)cycle, top->k_limit,
               top->d_limit, m.k_limit(), m.d_limit());
      error(buf);
    }
    if (top->dis_disabled != model.disabled(query)) {
      snprintf(buf, sizeof buf, "cycle %lu: disable answer for pf_id %03x is %u, expected %u", (unsigned long)cycle,
               query, top->dis_disabled, model.disabled(query));
      error(buf);
    }
  }

  void tick() {
    if (stimulus) stimulus();

    // apb master: start a transfer from idle or straight after an access
    if (!in_reset && phase == IDLE && !queue.empty()) {
      current = queue.front();
      queue.pop_front();
      phase = SETUP;
    }
    if (phase == SETUP && !in_reset) {
      current.expect_data = model.read(current.addr, current.write, gen, tgen, cycle, current.expect_error);
    }

    top->clk = 0;
    drive();
    top->eval();
    check_outputs();

    bool write_done = false;
    if (phase == ACCESS && !in_reset) {
      if (!top->pready) {
        snprintf(buf, sizeof buf, "cycle %lu: wait state on %03x", (unsigned long)cycle, current.addr);
        error(buf);
      } else {
        if (top->pslverr != current.expect_error) {
          snprintf(buf, sizeof buf, "cycle %lu: %s %03x PSLVERR %u, expected %u", (unsigned long)cycle,
                   current.write ? "write" : "read", current.addr, top->pslverr, current.expect_error);
          error(buf);
        }
        if (!current.write && top->prdata != current.expect_data) {
          snprintf(buf, sizeof buf, "cycle %lu: read %03x returned %08x, expected %08x", (unsigned long)cycle,
                   current.addr, top->prdata, current.expect_data);
          error(buf);
        }
        write_done = current.write && !current.expect_error;
        if (current.done) current.done(top->prdata, top->pslverr);
      }
    } else if (phase != IDLE && in_reset) {
      expect(!top->pready, "PREADY high during reset");
    }

    context->timeInc(1);
    top->clk = 1;
    top->eval();
    context->timeInc(1);

    // model step at the clock edge
    if (in_reset) {
      model.reset();
    } else {
      std::array<uint32_t, map::NUM_CNT> events{};
      for (int s = 0; s < map::SOURCES; s++)
        for (int i = 0; i < map::NUM_CNT; i++) events[i] += inc[s][i];
      events[map::USEFUL_L1] += model.pending.fb_l1;
      events[map::USEFUL_L2] += model.pending.fb_l2;
      model.count(events, cycle);
      model.acc_update();
      model.pending = acc_in;
      model.pending.issue = acc_in.issue && (issue_type == TYPE_PF_L2 || issue_type == TYPE_PF_L1);
      if (write_done) model.write(current.addr, current.data, current.strb);
    }

    // master phase for the next cycle
    if (in_reset) {
      phase = IDLE;
    } else if (phase == SETUP) {
      phase = ACCESS;
    } else if (phase == ACCESS && top->pready) {
      phase = IDLE;
    }
    cycle++;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }
  void drain() {
    while (!queue.empty() || phase != IDLE) tick();
  }
  void reset(int cycles) {
    in_reset = true;
    phase = IDLE;
    queue.clear();
    run(cycles);
    in_reset = false;
  }

  void read(uint32_t addr, std::function<void(uint32_t, bool)> done = nullptr) {
    queue.push_back(Apb{false, addr, 0, 0, done});
  }
  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xf) {
    queue.push_back(Apb{true, addr, data, strb, nullptr});
  }

  void quiet() {
    for (auto &s : inc) s.fill(0);
    acc_in = AccEvents();
    issue_type = TYPE_PF_L2;
    stimulus = nullptr;
  }

  void begin_case() {
    case_errors = 0;
    first_error.clear();
  }
  void end_case(const char *name, int assertion_errors_before) {
    drain();
    quiet();
    run(4);
    int assertion_errors = context->errorCount() - assertion_errors_before;
    if (assertion_errors > 0) error(std::to_string(assertion_errors) + " assertion failures");
    if (case_errors == 0) {
      printf("PASS %s\n", name);
      passed++;
    } else {
      printf("FAIL %s: %s (%d mismatches)\n", name, first_error.c_str(), case_errors);
      failed++;
    }
  }

  void random_increments(int max_per_source) {
    for (auto &s : inc)
      for (auto &v : s) v = rng() % (max_per_source + 1);
  }
};

// test cases
static void case_reset_pready(Bench &b) {
  // a master holding an access through reset must see PREADY low
  b.in_reset = true;
  b.current = Apb{false, map::ID, 0, 0, nullptr};
  b.phase = Bench::ACCESS;
  for (int i = 0; i < 8; i++) {
    b.in_reset = i < 6;
    b.top->clk = 0;
    b.drive();
    b.top->eval();
    if (i < 7) {
      b.expect(!b.top->pready, "PREADY high during reset or in the first cycle after it");
      b.expect(!b.top->pslverr, "PSLVERR high during reset");
    } else {
      // the held transfer completes in the second cycle after reset
      b.expect(b.top->pready && !b.top->pslverr && b.top->prdata == map::ID_VALUE, "held read of ID");
    }
    b.top->clk = 1;
    b.top->eval();
    if (b.in_reset) {
      b.model.reset();
    } else {
      b.model.count({}, b.cycle);
      b.model.acc_update();
    }
    b.cycle++;
  }
  b.phase = Bench::IDLE;
}

static void case_first_access(Bench &b) {
  // setup phase in the first cycle after reset
  b.read(map::ID);
  b.read(map::CTRL);
  b.drain();
  b.write(map::LIMITS, 0x00030707);
  b.drain();

  // reset again in mid-traffic, with counters counting and a write pending
  b.stimulus = [&b]() { b.random_increments(7); };
  b.run(20);
  b.write(map::THRESH, 0x00102003);
  b.tick();
  b.reset(3);
  b.quiet();
  b.read(map::LIMITS);
  b.read(map::THRESH);
  for (int i = 0; i < map::NUM_CNT; i++) b.read(map::CNT_BASE + 4 * i);
  b.drain();
}

static void case_reset_values(Bench &b) {
  b.reset(2);
  for (int i = 0; i < map::NUM_CNT; i++) b.read(map::CNT_BASE + 4 * i);
  b.drain();

  // spot checks written out from the register map
  const uint32_t addrs[6] = {map::CTRL, map::LIMITS, map::THRESH, map::REENABLE, map::STATUS, map::ID};
  uint32_t values[6] = {};
  for (int i = 0; i < 6; i++) b.read(addrs[i], [&values, i](uint32_t d, bool) { values[i] = d; });
  b.drain();
  b.expect(values[0] == 0x3f, "CTRL reset");
  b.expect(values[1] == 0x00080410, "LIMITS reset");
  b.expect(values[2] == 0x00a04002, "THRESH reset");
  b.expect(values[3] == 0x0000ffff, "REENABLE reset");
  b.expect(values[4] == 0x00000410, "STATUS reset");
  b.expect(values[5] == 0x4d500100, "ID value");
}

static void case_read_write(Bench &b) {
  std::uniform_int_distribution<uint32_t> any;
  const uint32_t rw[] = {map::CTRL, map::LIMITS, map::THRESH, map::REENABLE};
  for (int i = 0; i < 400; i++) {
    uint32_t addr = rw[b.rng() % 4];
    uint32_t data = any(b.rng) & ~0x100u;
    b.write(addr, data, 0xf);
    b.read(addr);
    if (i % 7 == 0) b.read(rw[b.rng() % 4]);
  }
  b.drain();
  b.gen = 0xa;
  b.tgen = 0x5;
  b.read(map::STATUS);
  b.drain();
  b.gen = 0;
  b.tgen = 0;
}

static void case_byte_strobes(Bench &b) {
  std::uniform_int_distribution<uint32_t> any;
  const uint32_t rw[] = {map::CTRL, map::LIMITS, map::THRESH, map::REENABLE};
  for (uint32_t a : rw) {
    for (uint32_t strb = 0; strb < 16; strb++) {
      b.write(a, any(b.rng) & ~0x100u, strb);
      b.read(a);
    }
  }
  b.drain();

  // one byte at a time, checked against values written out here
  uint32_t got = 0;
  b.write(map::REENABLE, 0x000fffff);
  b.write(map::REENABLE, 0x00001234, 0x1);
  b.write(map::REENABLE, 0x00560000, 0x4);
  b.read(map::REENABLE, [&got](uint32_t d, bool) { got = d; });
  b.drain();
  b.expect(got == 0x0006ff34, "REENABLE after byte writes");
  b.write(map::THRESH, 0xffffffff, 0x2);
  b.read(map::THRESH, [&got](uint32_t d, bool) { got = d; });
  b.drain();
  b.expect((got & 0x0000ff00) == 0x0000ff00, "THRESH LOW written alone");
}

static void case_clamping(Bench &b) {
  const uint32_t kd[] = {0, 1, 2, 15, 16, 17, 31};
  const uint32_t hop[] = {0, 1, 7, 8, 9, 15};
  uint32_t got = 0;
  for (uint32_t k : kd) {
    for (uint32_t h : hop) {
      uint32_t d = kd[b.rng() % 7];
      b.write(map::LIMITS, k | d << 8 | h << 16);
      b.read(map::LIMITS, [&got](uint32_t v, bool) { got = v; });
      b.drain();
      uint32_t expect = clampu(k, 1, 16) | clampu(d, 1, 16) << 8 | clampu(h, 1, 8) << 16;
      b.expect(got == expect, "LIMITS clamp");
    }
  }
  b.write(map::LIMITS, 0x00080410);
  b.drain();
}

static void case_errors(Bench &b) {
  uint32_t ctrl_before = b.model.enables;
  const uint32_t unmapped[] = {0x018, 0x01c, 0x0fc, 0x1b4, 0x1fc, 0x200, 0xffc, 0x001, 0x006, 0x102, 0x10b};
  for (uint32_t a : unmapped) {
    b.read(a);
    b.write(a, 0xffffffff);
  }
  b.write(map::STATUS, 0xffffffff);
  b.write(map::ID, 0);
  b.write(map::CNT_BASE, 0);
  b.write(map::CNT_BASE + 4 * 39, 0x12345678);
  b.read(map::ID);
  b.read(map::CTRL);
  b.drain();

  // errors written out from the map
  int errors = 0;
  auto count = [&errors](uint32_t, bool e) { errors += e; };
  for (uint32_t a : {0x018u, 0x1b4u, 0x002u}) b.read(a, count);
  for (uint32_t a : {map::STATUS, map::ID, map::CNT_BASE}) {
    b.write(a, 0);
    b.queue.back().done = count;
  }
  b.read(map::CTRL, count);
  b.read(map::CNT_BASE + 4 * 39, count);
  b.drain();
  b.expect(errors == 6, "PSLVERR count on six bad and two good accesses");
  b.expect(b.model.enables == ctrl_before, "failed writes changed CTRL");
}

static void case_counters(Bench &b) {
  // several increments per cycle from every source, reads under traffic
  b.stimulus = [&b]() {
    b.random_increments(7);
    b.acc_in.fb_l1 = b.rng() % 2;
    b.acc_in.fb_l2 = b.rng() % 2;
  };
  for (int round = 0; round < 30; round++) {
    b.run(b.rng() % 40);
    for (int i = 0; i < map::NUM_CNT; i++) b.read(map::CNT_BASE + 4 * i);
    b.drain();
  }

  // all sources at full rate, checked against a plain product
  b.stimulus = [&b]() {
    for (auto &s : b.inc) s.fill(7);
    b.acc_in.fb_l1 = true;
    b.acc_in.fb_l2 = true;
  };
  b.write(map::CTRL, 0x13f);
  b.drain();
  b.run(100);
  b.quiet();
  b.run(4);
  uint32_t got[map::NUM_CNT];
  for (int i = 0; i < map::NUM_CNT; i++) b.read(map::CNT_BASE + 4 * i, [&got, i](uint32_t d, bool) { got[i] = d; });
  b.drain();
  // 100 cycles after the clear, and feedback from the clear cycle on
  for (int i = 0; i < map::NUM_CNT; i++) {
    uint32_t expect = 6 * 7 * 100 + (i == map::USEFUL_L1 || i == map::USEFUL_L2 ? 101 : 0);
    b.expect(got[i] == expect, "counter " + std::to_string(i) + " at full rate");
  }
}

static void case_cnt_clear(Bench &b) {
  b.stimulus = [&b]() {
    b.random_increments(5);
    b.acc_in.fb_l1 = b.rng() % 3 == 0;
    b.acc_in.fb_l2 = b.rng() % 3 == 0;
  };
  b.run(50);

  // clear without byte 1 strobe does nothing; with it, enables change too
  b.write(map::CTRL, 0x100, 0x1);
  b.read(map::CNT_BASE + 4 * 3);
  b.write(map::CTRL, 0x12a, 0x3);
  b.read(map::CTRL);
  for (int i = 0; i < map::NUM_CNT; i++) b.read(map::CNT_BASE + 4 * i);
  b.drain();
  b.run(30);
  b.write(map::CTRL, 0x13f);
  b.read(map::CNT_BASE + 4 * 0);
  b.read(map::CNT_BASE + 4 * map::USEFUL_L1);
  b.write(map::CTRL, 0x13f);
  b.write(map::CTRL, 0x13f);
  b.read(map::CNT_BASE + 4 * map::USEFUL_L2);
  b.drain();

  // idle clear reads back zero
  b.quiet();
  b.run(4);
  b.write(map::CTRL, 0x13f);
  uint32_t got = 1;
  b.read(map::CNT_BASE + 4 * 17, [&got](uint32_t d, bool) { got = d; });
  b.drain();
  b.expect(got == 0, "counter not zero after an idle clear");
}

static void case_link_disable(Bench &b) {
  b.reset(2);
  b.write(map::REENABLE, 40);
  b.drain();

  // sixteen issues of a link that is never useful
  const uint32_t link = LINK_BIT | 0x125;
  b.query = link;
  int issued = 0;
  b.stimulus = [&]() {
    b.acc_in = AccEvents();
    if (issued < 16) {
      b.acc_in.issue = true;
      b.acc_in.issue_pf_id = link;
      b.issue_type = TYPE_PF_L1;
      issued++;
    }
  };
  // the 16th issue is in cycle 15, the verdict follows the settle time
  const int first_expected = 15 + 2 + SETTLE;
  const int stride_query = first_expected + 20;
  int disabled_cycles = 0, first = -1, last = -1;
  for (int t = 0; t < first_expected + 80; t++) {
    b.query = t == stride_query ? (link & ~LINK_BIT) : link;
    b.tick();
    if (t == stride_query) {
      b.expect(!b.sampled_disabled, "stride pf_id with a disabled link's low bits");
    } else if (b.sampled_disabled) {
      disabled_cycles++;
      if (first < 0) first = t;
      last = t;
    }
  }
  b.expect(disabled_cycles == 39, "link not disabled for exactly REENABLE cycles");
  b.expect(first == first_expected && last == first_expected + 39,
           "disable window position " + std::to_string(first) + ".." + std::to_string(last));

  // re-enabled with its counts restarted, then disabled again
  issued = 0;
  disabled_cycles = 0;
  for (int t = 0; t < first_expected + 60; t++) {
    b.tick();
    disabled_cycles += b.sampled_disabled;
  }
  b.expect(disabled_cycles == 40, "second disable after re-enable");

  // a useful link stays enabled
  const uint32_t good = LINK_BIT | 0x126;
  b.query = good;
  issued = 0;
  b.stimulus = [&]() {
    b.acc_in = AccEvents();
    if (issued < 32) {
      b.acc_in.issue = true;
      b.acc_in.issue_pf_id = good;
      b.acc_in.fb_l1 = issued % 8 == 3;
      b.acc_in.fb_l1_pf_id = good;
      b.acc_in.fb_l2 = issued % 8 == 5;
      b.acc_in.fb_l2_pf_id = good;
      issued++;
    }
  };
  disabled_cycles = 0;
  for (int t = 0; t < first_expected + 60; t++) {
    b.tick();
    disabled_cycles += b.sampled_disabled;
  }
  b.expect(disabled_cycles == 0, "useful link disabled");

  // stride pf_ids are never disabled, value reads are not counted
  b.query = 0x125;
  issued = 0;
  b.stimulus = [&]() {
    b.acc_in = AccEvents();
    b.acc_in.issue = true;
    b.acc_in.issue_pf_id = issued++ < 20 ? 0x125 : link;
    b.issue_type = issued < 20 ? TYPE_PF_L2 : TYPE_VREAD;
  };
  b.run(60);

  // zero REENABLE keeps a link off for one cycle
  b.quiet();
  b.write(map::REENABLE, 0);
  b.drain();
  b.query = LINK_BIT | 0x7ff;
  issued = 0;
  b.stimulus = [&]() {
    b.acc_in = AccEvents();
    if (issued < 16) {
      b.acc_in.issue = true;
      b.acc_in.issue_pf_id = LINK_BIT | 0x7ff;
      issued++;
    }
  };
  disabled_cycles = 0;
  for (int t = 0; t < first_expected + 30; t++) {
    b.tick();
    disabled_cycles += b.sampled_disabled;
  }
  b.expect(disabled_cycles == 1, "REENABLE of zero");
}

// A burst of 16 issues in cycles 0 to 15 with late feedback of the link in
// the given cycles. Returns the first and last cycle the link reads disabled.
struct Burst {
  uint32_t link;
  std::vector<int> feedback;
  int settle_issues_until = -1;  // issue in every cycle from 16 up to here
  int second_window_from = -1;   // then 16 issues from here, never useful
  int cycles = 0;
  int first = -1, last = -1, disabled_cycles = 0;
};

static void run_burst(Bench &b, Burst &burst) {
  int t = 0;
  b.query = burst.link;
  b.stimulus = [&]() {
    b.acc_in = AccEvents();
    b.issue_type = TYPE_PF_L2;
    bool window = t < 16;
    bool settle = t >= 16 && t <= burst.settle_issues_until;
    bool second = burst.second_window_from >= 0 && t >= burst.second_window_from && t < burst.second_window_from + 16;
    if (window || settle || second) {
      b.acc_in.issue = true;
      b.acc_in.issue_pf_id = burst.link;
    }
    for (size_t i = 0; i < burst.feedback.size(); i++) {
      if (burst.feedback[i] != t) continue;
      if (i % 2) {
        b.acc_in.fb_l1 = true;
        b.acc_in.fb_l1_pf_id = burst.link;
      } else {
        b.acc_in.fb_l2 = true;
        b.acc_in.fb_l2_pf_id = burst.link;
      }
    }
  };
  for (t = 0; t < burst.cycles; t++) {
    b.tick();
    if (b.sampled_disabled) {
      burst.disabled_cycles++;
      if (burst.first < 0) burst.first = t;
      burst.last = t;
    }
  }
  b.quiet();
}

static void case_settle_keeps(Bench &b) {
  b.reset(2);
  b.write(map::REENABLE, 40);
  b.drain();

  // two useful events after the window, the second in the last cycle of the
  // settle time, while the link keeps issuing
  Burst burst;
  burst.link = LINK_BIT | 0x4a1;
  burst.feedback = {15 + 100, 15 + SETTLE};
  burst.settle_issues_until = 265;
  burst.second_window_from = 300;
  burst.cycles = 700;
  run_burst(b, burst);

  // only the never-useful second window, with its own settle time, disables
  const int first_expected = 300 + 15 + 2 + SETTLE;
  b.expect(burst.first == first_expected && burst.last == first_expected + 39 && burst.disabled_cycles == 40,
           "disabled in cycles " + std::to_string(burst.first) + ".." + std::to_string(burst.last) +
               ", expected only the second window");
}

static void case_settle_too_late(Bench &b) {
  b.reset(2);
  b.write(map::REENABLE, 40);
  b.drain();

  // the second useful event comes one cycle after the settle time
  Burst burst;
  burst.link = LINK_BIT | 0x2c3;
  burst.feedback = {15 + 100, 15 + SETTLE + 1};
  burst.cycles = 400;
  run_burst(b, burst);

  const int first_expected = 15 + 2 + SETTLE;
  b.expect(burst.first == first_expected && burst.last == first_expected + 39 && burst.disabled_cycles == 40,
           "disabled in cycles " + std::to_string(burst.first) + ".." + std::to_string(burst.last));
}

static void epoch(Bench &b, int useful, int type = TYPE_PF_L2) {
  int n = 0;
  b.stimulus = [&b, &n, useful, type]() {
    b.acc_in = AccEvents();
    b.acc_in.issue = true;
    b.acc_in.issue_pf_id = n % 3 ? 0x040 : LINK_BIT | 0x300 | (n % 64);
    b.issue_type = type;
    b.acc_in.fb_l2 = n < useful;
    b.acc_in.fb_l2_pf_id = 0x040;
    n++;
  };
  b.run(512);
  b.quiet();
  b.run(3);
}

static void case_pollution(Bench &b) {
  b.reset(2);
  b.expect(b.top->k_limit == 16 && b.top->d_limit == 4, "limits after reset");
  const uint32_t k_seq[] = {8, 4, 2, 1, 1};
  const uint32_t d_seq[] = {2, 1, 1, 1, 1};
  for (int i = 0; i < 5; i++) {
    epoch(b, 0, i % 2 ? TYPE_PF_L1 : TYPE_PF_L2);
    b.expect(b.top->k_limit == k_seq[i] && b.top->d_limit == d_seq[i], "halving sequence");
  }
  uint32_t status = 0;
  b.read(map::STATUS, [&status](uint32_t d, bool) { status = d; });
  b.drain();
  b.expect((status & 0x1f1f) == 0x0101, "STATUS after pollution");
}

static void case_useful_raises(Bench &b) {
  // K and D start from 1 after case_pollution
  const int useful[] = {512, 512, 320, 321, 128, 127, 400};
  const uint32_t k_seq[] = {2, 3, 3, 4, 4, 2, 3};
  const uint32_t d_seq[] = {2, 3, 3, 4, 4, 2, 3};
  for (int i = 0; i < 7; i++) {
    epoch(b, useful[i]);
    b.expect(b.top->k_limit == k_seq[i] && b.top->d_limit == d_seq[i], "accuracy step " + std::to_string(i));
  }

  // grows up to K_MAX and D, clamped at once when they are lowered
  for (int i = 0; i < 14; i++) epoch(b, 512);
  b.expect(b.top->k_limit == 16 && b.top->d_limit == 4, "growth clamped at K_MAX and D");
  b.write(map::LIMITS, 0x00080203);
  b.drain();
  b.expect(b.top->k_limit == 3 && b.top->d_limit == 2, "lowered K_MAX and D");
  b.write(map::LIMITS, 0x00080410);
  b.drain();
  epoch(b, 512);
  b.expect(b.top->k_limit == 4 && b.top->d_limit == 3, "growth after raising K_MAX");
}

static void case_acc_random(Bench &b) {
  b.reset(2);
  b.model.disables = b.model.replacements = b.model.epochs_low = b.model.epochs_high = 0;
  b.model.kept = b.model.settle_issues = 0;
  b.write(map::REENABLE, 150);
  b.write(map::THRESH, 0x00b05003);
  b.drain();
  std::vector<uint32_t> pool;
  for (int i = 0; i < 90; i++) pool.push_back(LINK_BIT | (b.rng() & 0x7ff));
  for (int i = 0; i < 6; i++) pool.push_back(b.rng() & 0x7ff);
  b.stimulus = [&b, &pool]() {
    b.acc_in = AccEvents();
    b.acc_in.issue = b.rng() % 10 < 8;
    b.acc_in.issue_pf_id = pool[b.rng() % (b.cycle % 4000 < 2000 ? 40 : pool.size())];
    uint32_t r = b.rng() % 10;
    b.issue_type = r < 4 ? TYPE_PF_L2 : r < 9 ? TYPE_PF_L1 : TYPE_VREAD;
    bool rich = b.cycle / 3000 % 2;
    b.acc_in.fb_l1 = b.rng() % (rich ? 2 : 16) == 0;
    b.acc_in.fb_l1_pf_id = pool[b.rng() % 30];
    b.acc_in.fb_l2 = b.rng() % (rich ? 2 : 16) == 0;
    b.acc_in.fb_l2_pf_id = pool[b.rng() % pool.size()];
    b.query = pool[b.rng() % pool.size()];
    for (auto &s : b.inc) s.fill(0);
    b.inc[b.rng() % map::SOURCES][b.rng() % map::NUM_CNT] = b.rng() % 8;
  };
  for (int round = 0; round < 50; round++) {
    b.run(500);
    b.read(map::STATUS);
    b.read(map::CNT_BASE + 4 * map::USEFUL_L1);
    b.read(map::CNT_BASE + 4 * map::USEFUL_L2);
    b.read(map::CNT_BASE + 4 * (b.rng() % map::NUM_CNT));
    if (round % 10 == 9) b.write(map::LIMITS, (b.rng() % 16 + 1) | (b.rng() % 16 + 1) << 8 | 8 << 16);
    b.drain();
  }

  // the run must have reached every rule of the monitor
  const Model &m = b.model;
  printf("acc_random: %lu disables, %lu replacements, %lu low and %lu high epochs\n", (unsigned long)m.disables,
         (unsigned long)m.replacements, (unsigned long)m.epochs_low, (unsigned long)m.epochs_high);
  printf("acc_random: %lu links kept at a verdict, %lu issues in a settle time\n", (unsigned long)m.kept,
         (unsigned long)m.settle_issues);
  b.expect(m.disables >= 20 && m.replacements >= 100 && m.epochs_low >= 3 && m.epochs_high >= 3 && m.kept >= 20 &&
               m.settle_issues >= 100,
           "random run too short to reach every rule");
}

// the software header against the hardware definitions
static std::string defs_path;

static void case_header(Bench &b) {
  std::ifstream in(defs_path);
  b.expect(in.good(), "cannot open " + defs_path);
  std::map<std::string, long> defs;
  std::regex line("`define\\s+(MPF_(?:CNT|REG|CTRL)_\\w+|MPF_NUM_CNT)\\s+(?:\\d+'h([0-9a-fA-F_]+)|(\\d+))\\s*");
  std::string text;
  while (std::getline(in, text)) {
    std::smatch m;
    if (!std::regex_match(text, m, line)) continue;
    defs[m[1]] = m[2].matched ? std::stol(m[2].str(), nullptr, 16) : std::stol(m[3].str());
  }
#define H(name) {#name, (long)(name)}
  const std::pair<const char *, long> header[] = {
      H(MPF_REG_CTRL), H(MPF_REG_LIMITS), H(MPF_REG_THRESH), H(MPF_REG_REENABLE), H(MPF_REG_STATUS),
      H(MPF_REG_ID), H(MPF_REG_CNT_BASE), H(MPF_NUM_CNT), H(MPF_CNT_DROP_RECORD), H(MPF_CNT_DROP_OB_EXPIRE),
      H(MPF_CNT_DROP_OB_PURGE), H(MPF_CNT_DROP_LINK_QUEUE), H(MPF_CNT_OB_SUPERSEDED),
      H(MPF_CNT_DROP_CHASE_FULL), H(MPF_CNT_DROP_QUEUE_VREAD), H(MPF_CNT_DROP_QUEUE_CHASE),
      H(MPF_CNT_DROP_QUEUE_DIRECT), H(MPF_CNT_DROP_QUEUE_STRIDE), H(MPF_CNT_DROP_STALE), H(MPF_CNT_DROP_DISABLED),
      H(MPF_CNT_DROP_NONCANON), H(MPF_CNT_DROP_NULL), H(MPF_CNT_DROP_CROSS), H(MPF_CNT_DROP_FAULT),
      H(MPF_CNT_DROP_PERM), H(MPF_CNT_DROP_MISSQ), H(MPF_CNT_DROP_XLAT_OFF), H(MPF_CNT_DROP_FILTER),
      H(MPF_CNT_DROP_L2_ERR), H(MPF_CNT_DROP_TIMEOUT), H(MPF_CNT_DROP_RSP_UNMATCHED),
      H(MPF_CNT_DROP_TLB_UNMATCHED), H(MPF_CNT_DROP_TLB_STALE), H(MPF_CNT_DROP_WITHDRAW),
      H(MPF_CNT_DROP_ORT_FULL), H(MPF_CNT_DROP_CHASE_EVT), H(MPF_CNT_ISSUE_PF_L2), H(MPF_CNT_ISSUE_PF_L1),
      H(MPF_CNT_ISSUE_VREAD), H(MPF_CNT_USEFUL_L1), H(MPF_CNT_USEFUL_L2), H(MPF_CNT_LOADS), H(MPF_CNT_RECORDS),
      H(MPF_CNT_OBS_RECOGNIZED), H(MPF_CNT_LINKS_ALLOCATED), H(MPF_CNT_RUNAHEAD), H(MPF_CNT_HOPS),
      H(MPF_CNT_WALKS),
  };
  const std::pair<const char *, long> bits[] = {
      H(MPF_CTRL_EN),     H(MPF_CTRL_STRIDE_EN), H(MPF_CTRL_DIRECT_EN), H(MPF_CTRL_RUNAHEAD_EN),
      H(MPF_CTRL_HOP_EN), H(MPF_CTRL_L1_EN),     H(MPF_CTRL_CNT_CLEAR),
  };
#undef H
  int counters = 0;
  for (auto &d : defs)
    if (d.first.rfind("MPF_CNT_", 0) == 0 && d.first != "MPF_CNT_INC_W") counters++;
  b.expect(counters == MPF_NUM_CNT, "counter count differs between header and defines");
  for (auto &h : header) {
    auto it = defs.find(h.first);
    b.expect(it != defs.end() && it->second == h.second, std::string(h.first) + " differs from mpf_defs.vh");
  }
  for (auto &h : bits) {
    auto it = defs.find(h.first);
    b.expect(it != defs.end() && (1L << it->second) == h.second, std::string(h.first) + " differs from mpf_defs.vh");
  }

  // the header against the map used by this testbench
  b.expect(MPF_ID_VALUE == map::ID_VALUE && MPF_REG_CNT(39) == 0x19c, "header ID or counter offsets");
  b.expect(MPF_LIMITS_RESET == 0x00080410 && MPF_THRESH_RESET == 0x00a04002, "header reset values");
  uint32_t id = 0;
  b.read(MPF_REG_ID, [&id](uint32_t d, bool) { id = d; });
  b.drain();
  b.expect(id == MPF_ID_VALUE, "ID register against the header");
}

int main(int argc, char **argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]).rfind("+defs=", 0) == 0) defs_path = argv[i] + 6;
  context.fatalOnError(false);
  context.errorLimit(1000000);
  Bench b(&context);

  struct Case {
    const char *name;
    void (*body)(Bench &);
  };
  const Case cases[] = {
      {"reset_pready", case_reset_pready},
      {"first_access_after_reset", case_first_access},
      {"reset_values", case_reset_values},
      {"read_write", case_read_write},
      {"byte_strobes", case_byte_strobes},
      {"limit_clamping", case_clamping},
      {"pslverr", case_errors},
      {"counter_sums", case_counters},
      {"cnt_clear", case_cnt_clear},
      {"link_disable_reenable", case_link_disable},
      {"settle_feedback_keeps_link", case_settle_keeps},
      {"feedback_after_settle_disables", case_settle_too_late},
      {"pollution_halves_k", case_pollution},
      {"useful_raises_k", case_useful_raises},
      {"acc_random", case_acc_random},
      {"header_matches_defs", case_header},
  };
  b.reset(4);
  for (const Case &c : cases) {
    int before = context.errorCount();
    b.begin_case();
    c.body(b);
    b.end_case(c.name, before);
  }
  b.top->final();
  printf("%d passed, %d failed\n", b.passed, b.failed);
  delete b.top;
  return b.failed ? 1 : 0;
}
