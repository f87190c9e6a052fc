#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vmpf_link.h"
#include "link_ref.h"
#include "verilated.h"

using namespace link_ref;

// bit access on scalar and wide ports
template <class T>
static void put(T &port, int lo, int width, uint64_t value) {
  uint64_t mask = (width == 64) ? ~0ull : ((1ull << width) - 1);
  uint64_t cur = port;
  cur &= ~(mask << lo);
  cur |= (value & mask) << lo;
  port = T(cur);
}
template <std::size_t N>
static void put(VlWide<N> &port, int lo, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    uint32_t &word = port[bit / 32];
    word = (word & ~(1u << (bit % 32))) | (uint32_t((value >> i) & 1) << (bit % 32));
  }
}
template <class T>
static uint64_t get(const T &port, int lo, int width) {
  uint64_t mask = (width == 64) ? ~0ull : ((1ull << width) - 1);
  return (uint64_t(port) >> lo) & mask;
}
template <std::size_t N>
static uint64_t get(const VlWide<N> &port, int lo, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    v |= uint64_t((port[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return v;
}
static int64_t sext(uint64_t v, int width) {
  return int64_t(v << (64 - width)) >> (64 - width);
}

struct Step {
  bool valid[2] = {false, false};
  Record rec[2];
};

struct Event {
  int cycle;
  int index;
  int kind;
};

// program builder: records in program order, packed two per cycle
struct Program {
  std::vector<Step> steps;
  std::vector<Event> events;
  uint16_t stamp = 5;
  int lane = 2;

  uint16_t next_stamp() {
    stamp = (stamp + 1) & 1023;
    return stamp;
  }
  void cycle() { lane = 2; }
  void gap(int n) {
    for (int i = 0; i < n; i++) steps.push_back(Step());
    lane = 2;
  }
  void add(Record r) {
    if (lane >= 2) {
      steps.push_back(Step());
      lane = 0;
    }
    steps.back().valid[lane] = true;
    steps.back().rec[lane] = r;
    lane++;
  }
  void event(int index, int kind) {
    gap(8);
    events.push_back({int(steps.size()), index, kind});
    gap(8);
  }
  // a producer instance, returns its stamp
  uint16_t producer(uint16_t hash, uint64_t va, uint64_t value, bool conf = false,
                    int32_t stride = 0) {
    Record r;
    r.hash = hash;
    r.va = va;
    r.value = value;
    r.stamp = next_stamp();
    r.verdict_conf = conf;
    r.stride = stride;
    add(r);
    return r.stamp;
  }
  void consumer(uint16_t hash, uint64_t va, uint16_t prod_hash, uint16_t prod_stamp,
                bool is_int = true) {
    Record r;
    r.hash = hash;
    r.va = va;
    r.value = 0x5555;
    r.is_int = is_int;
    r.stamp = is_int ? next_stamp() : stamp;
    r.obs_valid = true;
    r.obs_hash = prod_hash;
    r.obs_stamp = prod_stamp;
    add(r);
  }
};

class Bench {
 public:
  Vmpf_link *dut;
  Outputs got[2];
  std::vector<int> got_cand_gen[2];
  Counts got_cnt;
  uint64_t now = 0;
  int gen = 0;
  int bad_gen = 0;
  std::vector<std::pair<uint64_t, int>> activity;

  explicit Bench(VerilatedContext *ctx) { dut = new Vmpf_link(ctx); }
  ~Bench() {
    dut->final();
    delete dut;
  }

  void clear_inputs() {
    dut->s_rec_valid = 0;
    dut->s_rec_obs_valid = 0;
    dut->s_verdict_valid = 0;
    dut->s_verdict_conf = 0;
    dut->s_cevt_valid = 0;
    dut->ctx_switch = 0;
  }

  void tick() {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    now++;
  }

  void reset(const Config &cfg) {
    clear_inputs();
    gen = 0;
    dut->ctx_gen = 0;
    configure(cfg);
    dut->rst_n = 0;
    for (int i = 0; i < 4; i++) tick();
    dut->rst_n = 1;
    got[0] = Outputs();
    got[1] = Outputs();
    got_cand_gen[0].clear();
    got_cand_gen[1].clear();
    got_cnt = Counts();
    activity.clear();
    bad_gen = 0;
  }

  void configure(const Config &cfg) {
    dut->ctrl_direct_en = cfg.direct_en;
    dut->ctrl_runahead_en = cfg.runahead_en;
    dut->ctrl_hop_en = cfg.hop_en;
    dut->ctrl_k_limit = cfg.k_limit;
    int n = 0;
    for (int i = 0; i < 32; i++) {
      put(dut->s_hop_valid, i, 1, 0);
    }
    for (int index = 0; index < kEntries && n < 32; index++) {
      if (!cfg.hop_active[index]) continue;
      put(dut->s_hop_valid, n, 1, 1);
      put(dut->s_hop_index, n * 9, 9, index);
      n++;
    }
  }

  void drive_record(int lane, const Record &r) {
    put(dut->s_rec_valid, lane, 1, 1);
    put(dut->s_rec_hash, lane * 16, 16, r.hash);
    put(dut->s_rec_va, lane * 64, 64, r.va);
    put(dut->s_rec_value, lane * 64, 64, r.value);
    put(dut->s_rec_funct3, lane * 3, 3, r.funct3);
    put(dut->s_rec_int, lane, 1, r.is_int);
    put(dut->s_rec_stamp, lane * 10, 10, r.stamp);
    put(dut->s_rec_gen, lane * kGenBits, kGenBits, gen);
    put(dut->s_rec_obs_valid, lane, 1, r.obs_valid);
    put(dut->s_rec_obs_hash, lane * 16, 16, r.obs_hash);
    put(dut->s_rec_obs_stamp, lane * 10, 10, r.obs_stamp);
  }

  void sample() {
    for (int b = 0; b < 2; b++) {
      int any = 0;
      if (get(dut->m_cand_valid, b, 1)) {
        got[b].cand.push_back({get(dut->m_cand_va, b * 64, 64), bool(get(dut->m_cand_va_ok, b, 1)),
                               uint16_t(get(dut->m_cand_pf_id, b * 12, 12))});
        got_cand_gen[b].push_back(int(get(dut->m_cand_gen, b * kGenBits, kGenBits)));
        if (int(get(dut->m_cand_gen, b * kGenBits, kGenBits)) != gen) bad_gen++;
        any = 1;
      }
      if (get(dut->m_alloc_valid, b, 1)) {
        Alloc a{};
        a.kind = get(dut->m_alloc_kind, b * 2, 2);
        a.index = get(dut->m_alloc_index, b * 9, 9);
        a.va = get(dut->m_alloc_va, b * 64, 64);
        a.ok = get(dut->m_alloc_va_ok, b, 1);
        a.funct3 = get(dut->m_alloc_funct3, b * 3, 3);
        a.slot_valid = get(dut->m_alloc_slot_valid, b * 4, 4);
        a.slot_self = get(dut->m_alloc_slot_self, b * 4, 4);
        for (int s = 0; s < 4; s++) {
          a.alpha[s] = get(dut->m_alloc_slot_alpha, (b * 4 + s) * 2, 2);
          a.beta[s] = sext(get(dut->m_alloc_slot_beta, (b * 4 + s) * 48, 48), 48);
        }
        got[b].alloc.push_back(a);
        if (int(get(dut->m_alloc_gen, b * kGenBits, kGenBits)) != gen) bad_gen++;
        any = 1;
      }
      if (get(dut->m_probe_valid, b, 1)) {
        got[b].probe.push_back(
            {uint16_t(get(dut->m_probe_index, b * 9, 9)), get(dut->m_probe_line, b * 58, 58)});
        if (int(get(dut->m_probe_gen, b * kGenBits, kGenBits)) != gen) bad_gen++;
        any = 1;
      }
      if (get(dut->m_ra_valid, b, 1)) {
        got[b].notice.push_back(
            {uint16_t(get(dut->m_ra_hash, b * 16, 16)), bool(get(dut->m_ra_on, b, 1))});
      }
      if (get(dut->m_csel_flip_valid, b, 1)) {
        got[b].flip.push_back(get(dut->m_csel_flip_index, b * 8, 8));
      }
      if (any) activity.push_back({now, b});
    }
    uint64_t *f[8] = {&got_cnt.purge,      &got_cnt.expire,      &got_cnt.recognized,
                      &got_cnt.allocated,  &got_cnt.queue_drop,  &got_cnt.direct_drop,
                      &got_cnt.flip_drop,  &got_cnt.stale};
    int idx[8] = {2, 1, 35, 36, 3, 8, 40, 10};
    for (int i = 0; i < 8; i++) *f[i] += get(dut->m_cnt_inc, idx[i] * 3, 3);
  }

  // runs a program; switch_at names a cycle with a context switch
  void run(const Program &p, int tail = 60, int switch_at = -1) {
    size_t total = p.steps.size() + tail;
    for (size_t t = 0; t < total; t++) {
      clear_inputs();
      if (int(t) == switch_at) {
        gen = (gen + 1) & ((1 << kGenBits) - 1);
        dut->ctx_switch = 1;
        dut->ctx_gen = gen;
      }
      if (t < p.steps.size())
        for (int l = 0; l < 2; l++)
          if (p.steps[t].valid[l]) drive_record(l, p.steps[t].rec[l]);
      if (t >= 2 && t - 2 < p.steps.size())
        for (int l = 0; l < 2; l++)
          if (p.steps[t - 2].valid[l]) {
            put(dut->s_verdict_valid, l, 1, 1);
            put(dut->s_verdict_conf, l, 1, p.steps[t - 2].rec[l].verdict_conf);
            put(dut->s_verdict_stride, l * 24, 24, uint32_t(p.steps[t - 2].rec[l].stride));
          }
      for (auto &e : p.events)
        if (e.cycle == int(t)) {
          dut->s_cevt_valid = 1;
          dut->s_cevt_index = e.index;
          dut->s_cevt_kind = e.kind;
        }
      dut->eval();
      sample();
      tick();
    }
  }
};

static void feed(Model &m, const Program &p, int switch_at = -1) {
  for (size_t t = 0; t < p.steps.size(); t++) {
    if (int(t) == switch_at) m.context_switch();
    for (auto &e : p.events)
      if (e.cycle == int(t)) m.event(e.index, e.kind);
    for (int l = 0; l < 2; l++)
      if (p.steps[t].valid[l]) m.record(p.steps[t].rec[l]);
  }
}

// comparison
struct Check {
  std::string name;
  int fails = 0;
  void expect(bool ok, const char *what, long long a = 0, long long b = 0) {
    if (!ok) {
      if (fails < 8) printf("  [%s] FAIL: %s (%lld vs %lld)\n", name.c_str(), what, a, b);
      fails++;
    }
  }
};

template <class T, class F>
static void same_list(Check &c, const char *what, int bank, const std::vector<T> &got,
                      const std::vector<T> &exp, F show) {
  size_t n = std::min(got.size(), exp.size());
  for (size_t i = 0; i < n; i++)
    if (!(got[i] == exp[i])) {
      char buf[256];
      snprintf(buf, sizeof buf, "%s bank %d item %zu differs: got %s exp %s", what, bank, i,
               show(got[i]).c_str(), show(exp[i]).c_str());
      c.expect(false, buf);
      return;
    }
  char buf[128];
  snprintf(buf, sizeof buf, "%s bank %d count", what, bank);
  c.expect(got.size() == exp.size(), buf, got.size(), exp.size());
}

static std::string show_cand(const Cand &x) {
  char b[96];
  snprintf(b, sizeof b, "{va %016llx ok %d id %03x}", (unsigned long long)x.va, x.ok, x.pf_id);
  return b;
}
static std::string show_alloc(const Alloc &x) {
  char b[160];
  snprintf(b, sizeof b, "{kind %d idx %03x va %016llx ok %d slots %x self %x}", x.kind, x.index,
           (unsigned long long)x.va, x.ok, x.slot_valid, x.slot_self);
  return b;
}
static std::string show_probe(const Probe &x) {
  char b[64];
  snprintf(b, sizeof b, "{idx %03x line %llx}", x.index, (unsigned long long)x.line);
  return b;
}
static std::string show_notice(const Notice &x) {
  char b[64];
  snprintf(b, sizeof b, "{hash %04x on %d}", x.hash, x.on);
  return b;
}
static std::string show_int(const int &x) { return std::to_string(x); }

// the RTL stream must be the reference stream less exactly the counted drops
template <class T>
static uint64_t subsequence(Check &c, const char *what, int bank, const std::vector<T> &got,
                            const std::vector<T> &exp) {
  size_t j = 0;
  uint64_t skipped = 0;
  for (size_t i = 0; i < got.size(); i++) {
    while (j < exp.size() && !(exp[j] == got[i])) {
      j++;
      skipped++;
    }
    if (j == exp.size()) {
      char buf[128];
      snprintf(buf, sizeof buf, "%s not in the reference stream", what);
      c.expect(false, buf, bank, i);
      return skipped;
    }
    j++;
  }
  return skipped + (exp.size() - j);
}

static void compare(Check &c, Bench &bench, Model &m, bool direct_drops = false,
                    bool flip_drops = false) {
  uint64_t skipped = 0;
  uint64_t flips_lost = 0;
  for (int b = 0; b < 2; b++) {
    if (direct_drops)
      skipped += subsequence(c, "direct candidate", b, bench.got[b].cand, m.out[b].cand);
    else
      same_list(c, "direct candidate", b, bench.got[b].cand, m.out[b].cand, show_cand);
    same_list(c, "allocation", b, bench.got[b].alloc, m.out[b].alloc, show_alloc);
    same_list(c, "probe", b, bench.got[b].probe, m.out[b].probe, show_probe);
    same_list(c, "run-ahead notice", b, bench.got[b].notice, m.out[b].notice, show_notice);
    if (flip_drops)
      flips_lost += subsequence(c, "chain-select flip", b, bench.got[b].flip, m.out[b].flip);
    else
      same_list(c, "chain-select flip", b, bench.got[b].flip, m.out[b].flip, show_int);
  }
  c.expect(bench.got_cnt.flip_drop == flips_lost, "flip drop count", bench.got_cnt.flip_drop,
           flips_lost);
  c.expect(bench.got_cnt.purge == m.cnt.purge, "OB purge count", bench.got_cnt.purge, m.cnt.purge);
  c.expect(bench.got_cnt.expire == m.cnt.expire, "OB expire count", bench.got_cnt.expire,
           m.cnt.expire);
  c.expect(bench.got_cnt.recognized == m.cnt.recognized, "recognized count",
           bench.got_cnt.recognized, m.cnt.recognized);
  c.expect(bench.got_cnt.allocated == m.cnt.allocated, "links allocated count",
           bench.got_cnt.allocated, m.cnt.allocated);
  c.expect(bench.got_cnt.queue_drop == 0, "link queue drops", bench.got_cnt.queue_drop, 0);
  c.expect(bench.got_cnt.direct_drop == skipped, "direct buffer drops", bench.got_cnt.direct_drop,
           skipped);
  c.expect(bench.got_cnt.stale == 0, "stale candidates without a switch", bench.got_cnt.stale, 0);
  c.expect(bench.bad_gen == 0, "outputs of an old generation", bench.bad_gen, 0);
}

static Config base_config() {
  Config cfg;
  cfg.hop_en = false;
  cfg.runahead_en = false;
  return cfg;
}

// tests
const uint16_t P = 0x1235;
const uint16_t Q = 0x3457;
const uint16_t C = 0x4562;
const uint16_t D = 0x78a0;

static int test_pairing(Bench &bench) {
  Check c{"stamp pairing"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  const int64_t beta = 0x18;
  auto v = [](int i) { return uint64_t(0x40000000 + i * 0x40); };
  std::set<uint64_t> truth;
  uint16_t sp[40];
  for (int i = 0; i < 24; i++) truth.insert(v(i) + beta);
  for (int i = 0; i < 12; i++) {
    if (i == 8) {
      sp[i] = p.next_stamp();  // producer record dropped
    } else {
      sp[i] = p.producer(P, 0x9000 + 8 * i, v(i));
    }
    p.cycle();
    p.consumer(C, v(i) + beta, P, sp[i]);
    p.gap(2);
  }
  // consumer 12 retires after producer 13
  sp[12] = p.producer(P, 0x9000 + 8 * 12, v(12));
  p.gap(2);
  sp[13] = p.producer(P, 0x9000 + 8 * 13, v(13));
  p.gap(2);
  p.consumer(C, v(12) + beta, P, sp[12]);
  p.gap(2);
  p.consumer(C, v(13) + beta, P, sp[13]);
  p.gap(2);
  for (int i = 14; i < 20; i++) {
    sp[i] = p.producer(P, 0x9000 + 8 * i, v(i));
    p.cycle();
    p.consumer(C, v(i) + beta, P, sp[i]);
    p.gap(2);
  }
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);
  c.expect(m.cnt.purge == 3, "reference purge count", m.cnt.purge, 3);
  for (auto &x : bench.got[1].cand) c.expect(truth.count(x.va) == 1, "candidate off the link", x.va);
  c.expect(bench.got[1].cand.size() >= 10, "too few candidates", bench.got[1].cand.size(), 10);
  return c.fails;
}

static int test_beta48(Bench &bench) {
  Check c{"beta at the 48-bit sign"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  const int64_t beta = (int64_t(1) << 47) - 0x40;
  const int64_t marker = -(int64_t(1) << 47);
  auto v = [](int i) { return uint64_t(0x1000 * (i + 1)); };
  uint16_t s;
  for (int i = 0; i < 8; i++) {
    s = p.producer(P, 0x100 + 8 * i, v(i));
    p.cycle();
    p.consumer(C, v(i) + beta, P, s);
    p.consumer(D, v(i) + marker, P, s);
    p.gap(2);
  }
  // the value runs past the signed range of the sum
  const uint64_t big = 0x7fffffffffffff00ull;
  s = p.producer(P, 0x200, big);
  p.gap(2);
  p.consumer(C, big + beta, P, s);  // beta_i wraps past 2^47
  p.gap(2);
  s = p.producer(P, 0x208, v(9));
  p.gap(2);
  p.consumer(C, v(9) + beta, P, s);
  p.gap(2);
  s = p.producer(P, 0x210, v(10));
  p.gap(4);
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);
  bool overflow_seen = false;
  for (auto &x : bench.got[1].cand) {
    if (x.va == big + uint64_t(beta)) overflow_seen = !x.ok;
    c.expect(x.va != v(0) + uint64_t(marker), "candidate from the marker beta", x.va);
  }
  c.expect(overflow_seen, "overflowing candidate without va_ok = 0");
  // the wrapped observation leaves alpha 1 unusable, so the last two ops predict nothing
  int last_id_count = 0;
  for (auto &x : bench.got[1].cand)
    if (x.va == v(9) + uint64_t(beta) || x.va == v(10) + uint64_t(beta)) last_id_count++;
  c.expect(last_id_count == 0, "prediction after an unusable beta", last_id_count, 0);
  return c.fails;
}

// a beta_i out of the 48-bit range is a mismatch: Q 3 -> 2 with the marker,
// then 2 -> 1 with the true beta, 1 -> 2, and the slot predicts again
static int test_beta_range(Bench &bench) {
  Check c{"out-of-range beta_i decrements Q"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  const uint64_t beta = 16;
  const uint64_t garbage = 0xf1bbcdcba182093dull;
  const int garbage_at = 20;
  const int end = 30;
  auto v = [](int i) { return uint64_t(0x100000 + 0x1000 * i); };
  for (int i = 0; i < end; i++) {
    uint16_t s = p.producer(P, 0x9000 + 8 * i, i == garbage_at ? garbage : v(i));
    p.cycle();
    p.consumer(C, v(i) + beta, P, s);
    p.gap(2);
  }
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);

  // op i applies the observation of instance i - 1: the slot is taken at op 2
  // and predicts from op 5, op 21 mismatches at Q 3, op 22 meets the marker
  // at Q 2 and op 23 matches at Q 1, so op 24 is the first to predict again
  std::vector<uint64_t> expected;
  for (int i = 5; i < end; i++) {
    if (i > garbage_at && i < garbage_at + 4) continue;
    expected.push_back((i == garbage_at ? garbage : v(i)) + beta);
  }
  c.expect(bench.got[1].cand.size() == expected.size(), "direct candidates",
           bench.got[1].cand.size(), expected.size());
  for (size_t i = 0; i < expected.size() && i < bench.got[1].cand.size(); i++)
    c.expect(bench.got[1].cand[i].va == expected[i], "direct candidate address",
             bench.got[1].cand[i].va, expected[i]);
  c.expect(bench.got[0].flip.empty() && bench.got[1].flip.empty(), "chain-select flip sent",
           bench.got[0].flip.size() + bench.got[1].flip.size(), 0);
  // ops 5 to 20 and 24 to 29 match at Q 2 or 3
  c.expect(bench.got_cnt.recognized == 22, "OBS_RECOGNIZED", bench.got_cnt.recognized, 22);
  c.expect(bench.got_cnt.purge == 1, "DROP_OB_PURGE", bench.got_cnt.purge, 1);
  return c.fails;
}

// an op applies the observation of the entry's stamp behind newer ones of
// dropped producer records, and purges the newer ones
static int test_stamp_select(Bench &bench) {
  Check c{"observation of the entry's stamp behind newer ones"};
  Config cfg = base_config();
  const uint64_t beta = 0x30;
  auto v = [](int i) { return uint64_t(0x200000 + 0x1000 * i); };

  // one instance of stamp s8 and four newer ones wait when instance 13 runs
  {
    bench.reset(cfg);
    Model m;
    m.cfg = cfg;
    Program p;
    for (int i = 0; i < 15; i++) {
      uint16_t s = (i >= 9 && i < 13) ? p.next_stamp() : p.producer(P, 0x9000 + 8 * i, v(i));
      p.cycle();
      if (i < 14) p.consumer(C, v(i) + beta, P, s);
      p.gap(2);
    }
    feed(m, p);
    bench.run(p);
    compare(c, bench, m);
    // op 1 allocates and purges one, ops 5 to 8, 13 and 14 match at Q 3, and
    // op 13 purges the four newer observations
    c.expect(bench.got_cnt.recognized == 6, "OBS_RECOGNIZED", bench.got_cnt.recognized, 6);
    c.expect(bench.got_cnt.purge == 5, "DROP_OB_PURGE", bench.got_cnt.purge, 5);
  }

  // the same with a self-link producer, whose op carries a self-observation
  // of the newest dropped instance, behind three newer ones
  {
    bench.reset(cfg);
    Model m;
    m.cfg = cfg;
    Program p;
    uint16_t last = 0;
    for (int i = 0; i < 14; i++) {
      uint16_t s;
      if (i >= 9 && i < 12) {
        s = p.next_stamp();
      } else {
        Record r;
        r.hash = Q;
        r.va = (i == 0) ? 0x9000 : v(i - 1) + 8;
        r.value = v(i);
        r.stamp = s = p.next_stamp();
        r.obs_valid = i > 0;
        r.obs_hash = Q;
        r.obs_stamp = last;
        p.add(r);
      }
      last = s;
      p.cycle();
      if (i < 13) p.consumer(D, v(i) + beta, Q, s);
      p.gap(2);
    }
    feed(m, p);
    bench.run(p);
    compare(c, bench, m);
    // op 1 allocates and purges two, op 2 takes the self slot and purges the
    // consumer, the self slot matches at Q 2 or 3 in ops 5 to 8 and 13 and
    // the consumer in 6 to 8, 12 and 13; op 12 purges its self-observation
    // and the three newer observations
    c.expect(bench.got_cnt.recognized == 10, "OBS_RECOGNIZED (self)", bench.got_cnt.recognized, 10);
    c.expect(bench.got_cnt.purge == 7, "DROP_OB_PURGE (self)", bench.got_cnt.purge, 7);
  }
  return c.fails;
}

// An op of a self-link producer applies its self-observation and three buffered observations, so
// the oldest consumer is the fourth observation applied. It must keep training its own slot.
static int test_self_and_three(Bench &bench) {
  Check c{"self-observation applied with three buffered ones"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  const uint16_t cons[3] = {C, D, 0x2cd4};
  auto v = [](int i) { return uint64_t(0x300000 + 0x1000 * i); };
  auto cons_va = [&](int i, int k) { return v(i) + 0x100 * (k + 1); };
  const uint64_t self_beta = 0x8;
  const int self_from = 8;
  const int last = 16;
  uint16_t prev = 0;

  // three consumers fill three slots and train before the producer's records carry
  // self-observations, which take the fourth slot, and the first consumer retires first
  for (int i = 0; i <= last; i++) {
    Record r;
    r.hash = Q;
    r.va = (i == 0) ? 0x9000 : v(i - 1) + self_beta;
    r.value = v(i);
    r.stamp = p.next_stamp();
    r.obs_valid = i >= self_from;
    r.obs_hash = Q;
    r.obs_stamp = prev;
    prev = r.stamp;
    p.add(r);
    p.cycle();
    if (i < last)
      for (int k = 0; k < 3; k++) p.consumer(cons[k], cons_va(i, k), Q, r.stamp);
    p.gap(2);
  }
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);

  // the premise, from the reference: all four consumers sit in their own slots at Q 3
  const Entry &e = m.entry[Q & 511];
  uint16_t want[4] = {Q, cons[0], cons[1], cons[2]};
  for (int w = 0; w < 4; w++) {
    bool held = false;
    for (int s = 0; s < kSlots; s++)
      if (e.slot[s].valid && e.slot[s].hash == want[w] && e.slot[s].q[0] == 3) held = true;
    c.expect(held, "reference slot missing or untrained", w, want[w]);
  }

  // once the self slot reaches Q 2, every op predicts all four consumers
  for (int i = self_from + 3; i <= last; i++) {
    uint64_t next[4] = {v(i) + self_beta, cons_va(i, 0), cons_va(i, 1), cons_va(i, 2)};
    for (int w = 0; w < 4; w++) {
      int exp = 0, got = 0;
      for (auto &x : m.out[1].cand) exp += x.va == next[w];
      for (auto &x : bench.got[1].cand) got += x.va == next[w];
      c.expect(exp == 1, "reference prediction missing", i, w);
      c.expect(got == exp, "prediction of a consumer", i, w);
    }
  }
  return c.fails;
}

static int test_line_merge(Bench &bench) {
  Check c{"line merge of direct candidates"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  const uint16_t e = 0x2cd4;
  uint16_t s;
  // two fields of one node share a line, a third sits in another line
  for (int i = 0; i < 10; i++) {
    uint64_t v = 0x50000 + 0x80 * i;
    s = p.producer(P, 0x100 + 8 * i, v);
    p.cycle();
    p.consumer(C, v + 0x8, P, s);
    p.consumer(D, v + 0x10, P, s);
    p.cycle();
    p.consumer(e, v + 0x1000, P, s);
    p.gap(2);
  }
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);
  std::map<uint64_t, int> per_line;
  for (auto &x : bench.got[1].cand) per_line[x.va >> 6]++;
  for (auto &kv : per_line) c.expect(kv.second == 1, "two candidates in one line", kv.first, kv.second);
  c.expect(per_line.size() >= 8, "too few candidate lines", per_line.size(), 8);
  return c.fails;
}

static int test_slot_replace(Bench &bench) {
  Check c{"slot replacement by lowest best Q"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  const uint16_t cons[5] = {0x4562, 0x78a0, 0x2cd4, 0x6e12, 0x5b36};
  std::mt19937_64 rng(5);
  uint16_t s;
  // four consumers fill the slots, the fourth never repeats its beta
  for (int i = 0; i < 16; i++) {
    uint64_t v = 0x60000 + 0x100 * i;
    s = p.producer(P, 0x100 + 8 * i, v);
    p.cycle();
    for (int n = 0; n < 4; n++) {
      int k = (n + 3) % 4;  // the noisy consumer retires first, so it gets the last slot
      uint64_t va = (k == 3) ? (rng() & 0xfffffff8ull) : v + 0x1000 * (k + 1);
      bool quiet = (i >= 10 && (k == 3 || ((k == 1 || k == 2) && i < 12)));
      if (!quiet) p.consumer(cons[k], va, P, s);
    }
    // the newcomer must take the noisy consumer's slot, not a confident one
    if (i >= 10) p.consumer(cons[4], v + 0x8000, P, s);
    p.gap(2);
  }
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);
  // the three steady consumers keep predicting after the fifth one arrives
  std::set<uint64_t> late;
  for (int i = 12; i < 16; i++)
    for (int k = 0; k < 3; k++) late.insert(0x60000 + 0x100 * i + 0x1000 * (k + 1));
  int steady = 0;
  for (auto &x : bench.got[1].cand) steady += late.count(x.va);
  c.expect(steady == 12, "steady consumer predictions after the fifth consumer", steady, 12);
  return c.fails;
}

// A known consumer whose slot has the lowest best Q meets a new consumer in one op, with every
// slot valid. The new consumer must take another slot.
static int test_slot_keep(Bench &bench) {
  Check c{"matched slot kept against a new consumer"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  const uint16_t known = 0x4562;
  const uint16_t steady[3] = {0x78a0, 0x2cd4, 0x6e12};
  const uint16_t newcomer = 0x5b36;
  auto v = [](int i) { return uint64_t(0x70000 + 0x200 * i); };
  auto steady_va = [&](int i, int k) { return v(i) + 0x1000 * (k + 1); };
  const uint64_t known_beta = 0x48;
  uint16_t s;

  // the first op allocates the entry, the known consumer then takes slot 0 once, and the others
  // fill one slot per op and train to Q = 3
  s = p.producer(P, 0x100, v(0));
  p.cycle();
  p.consumer(steady[0], steady_va(0, 0), P, s);
  p.gap(2);
  s = p.producer(P, 0x108, v(1));
  p.cycle();
  p.consumer(known, v(1) + known_beta, P, s);
  p.gap(2);
  for (int i = 2; i < 12; i++) {
    s = p.producer(P, 0x100 + 8 * i, v(i));
    p.cycle();
    for (int k = 0; k < 3; k++) p.consumer(steady[k], steady_va(i, k), P, s);
    p.gap(2);
  }

  // the known consumer repeats its beta beside a new consumer
  const int meet = 12;
  s = p.producer(P, 0x100 + 8 * meet, v(meet));
  p.cycle();
  p.consumer(known, v(meet) + known_beta, P, s);
  p.consumer(newcomer, v(meet) + 0x8000, P, s);
  p.gap(2);

  // the known consumer goes on until it predicts
  for (int i = meet + 1; i < meet + 5; i++) {
    s = p.producer(P, 0x100 + 8 * i, v(i));
    p.cycle();
    p.consumer(known, v(i) + known_beta, P, s);
    p.gap(2);
  }
  s = p.producer(P, 0x100 + 8 * (meet + 5), v(meet + 5));
  p.gap(4);

  feed(m, p);
  bench.run(p);
  compare(c, bench, m);

  // the premise, from the reference: slot 0 still holds the known consumer
  const Entry &e = m.entry[P & 511];
  c.expect(e.slot[0].valid && e.slot[0].hash == known, "reference lost the known consumer",
           e.slot[0].hash, known);
  bool slot1_new = e.slot[1].valid && e.slot[1].hash == newcomer;
  c.expect(slot1_new, "reference did not place the new consumer in slot 1", e.slot[1].hash,
           newcomer);

  // the known consumer's late instances are predicted by the RTL
  int known_hits = 0;
  for (int i = meet + 3; i <= meet + 5; i++)
    for (auto &x : bench.got[1].cand)
      if (x.va == v(i) + known_beta && x.pf_id == (0x800 | (P & 511) << 2)) known_hits++;
  int known_exp = 0;
  for (int i = meet + 3; i <= meet + 5; i++)
    for (auto &x : m.out[1].cand)
      if (x.va == v(i) + known_beta && x.pf_id == (0x800 | (P & 511) << 2)) known_exp++;
  c.expect(known_exp > 0, "reference has no prediction of the known consumer", known_exp, 1);
  c.expect(known_hits == known_exp, "predictions of the known consumer from slot 0", known_hits,
           known_exp);
  return c.fails;
}

static int test_back_to_back(Bench &bench) {
  Check c{"same-entry back-to-back ops"};
  Config cfg = base_config();
  cfg.runahead_en = true;
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  std::mt19937 rng(7);
  uint16_t sp = 0, sq = 0;
  uint64_t vp = 0x5000, vq = 0x9000;
  // consumer of the previous instance first, producer second, every cycle
  for (int i = 0; i < 24; i++) {
    if (i > 0) p.consumer(C, vp + 0x20, P, sp);
    vp += 0x40;
    sp = p.producer(P, 0x7000 + 8 * i, vp, (rng() % 4) == 0, 8);
    p.cycle();
  }
  // two entries of one bank alternate every cycle
  for (int i = 0; i < 24; i++) {
    if (i & 1) {
      p.consumer(D, 4 * vq + 0x100, Q, sq);
      vq += 3;
      sq = p.producer(Q, 0xa000 + 8 * i, vq);
    } else {
      p.consumer(C, vp + 0x20, P, sp);
      vp += 0x40;
      sp = p.producer(P, 0x7000 + 8 * i, vp);
    }
    p.cycle();
  }
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);
  c.expect(bench.got[1].cand.size() > 20, "too few candidates", bench.got[1].cand.size(), 20);
  return c.fails;
}

static int test_self_loop(Bench &bench) {
  Check c{"one-PC self-link loop at 1.33 ops per cycle"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  uint64_t node = 0x100000;
  uint16_t prev = 0;
  // list walk, p = p->next with nodes 64 bytes apart, lanes 2, 1, 1
  auto walk = [&](Program &prog, int count) {
    for (int i = 0; i < count; i++) {
      Record r;
      r.hash = P;
      r.va = node;
      r.value = node + 0x40;
      r.stamp = prog.next_stamp();
      r.obs_valid = (i > 0);
      r.obs_hash = P;
      r.obs_stamp = prev;
      prev = r.stamp;
      node += 0x40;
      prog.add(r);
      if (i % 4 == 1 || i % 4 == 2 || i % 4 == 3) prog.cycle();
    }
  };
  walk(p, 85);
  feed(m, p);
  bench.run(p, 80);
  compare(c, bench, m);
  c.expect(bench.got[1].cand.size() > 70, "too few candidates", bench.got[1].cand.size(), 70);

  // a longer burst overflows the queue; compare drops with a queue count
  Check d{"self-link burst past the queue depth"};
  bench.reset(cfg);
  Program q;
  prev = 0;
  walk(q, 240);
  bench.run(q, 120);
  int occupancy = 0, drops = 0;
  for (auto &st : q.steps) {
    int ops = st.valid[0] + st.valid[1];
    int served = (occupancy > 0 || ops > 0) ? 1 : 0;
    int arrive = ops;
    occupancy += arrive - served;
    if (occupancy > 32) {
      drops += occupancy - 32;
      occupancy = 32;
    }
    if (occupancy < 0) occupancy = 0;
  }
  d.expect(std::llabs((long long)bench.got_cnt.queue_drop - drops) <= 4, "queue drops",
           bench.got_cnt.queue_drop, drops);
  d.expect(bench.got_cnt.queue_drop > 0, "no queue drop in an overflowing burst");
  return c.fails + d.fails;
}

static int test_hysteresis(Bench &bench) {
  Check c{"hysteresis allocation"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  const uint16_t p2 = P ^ 0x2a00;  // same index, other tag
  uint16_t s;
  for (int i = 0; i < 8; i++) {
    s = p.producer(P, 0x100 + 8 * i, 0x8000 + 0x40 * i);
    p.gap(1);
    p.consumer(C, 0x8000 + 0x40 * i + 0x10, P, s);
    p.gap(2);
  }
  uint64_t allocs_before = 1;
  for (int i = 0; i < 4; i++) {
    s = p.producer(p2, 0x300 + 8 * i, 0x20000 + 0x80 * i);
    p.gap(1);
    p.consumer(D, 0x20000 + 0x80 * i + 0x8, p2, s);
    p.gap(2);
  }
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);
  // first conflict clears the bit, the second replaces the entry
  c.expect(bench.got_cnt.allocated == allocs_before + 1, "allocations", bench.got_cnt.allocated,
           allocs_before + 1);
  return c.fails;
}

// self-observations of ops whose tag misses: an allocation and a protected
// entry each count the self-observation as purged (R4-3)
static int test_self_miss(Bench &bench) {
  Check c{"self-observation of a missing op"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  const uint16_t p2 = P ^ 0x2a00;  // same index as P, other tag
  uint16_t s;
  // P trained by consumer C; P's second op allocates and purges the
  // observation of the first instance
  for (int i = 0; i < 8; i++) {
    s = p.producer(P, 0x100 + 8 * i, 0x8000 + 0x40 * i);
    p.gap(1);
    p.consumer(C, 0x8000 + 0x40 * i + 0x10, P, s);
    p.gap(2);
  }
  // a self-link walk of Q: its first op allocates with a self-observation
  uint16_t prev = 0;
  for (int i = 0; i < 3; i++) {
    Record r;
    r.hash = Q;
    r.va = 0x200000 + 0x40 * i;
    r.value = 0x200000 + 0x40 * (i + 1);
    r.stamp = p.next_stamp();
    r.obs_valid = (i > 0);
    r.obs_hash = Q;
    r.obs_stamp = prev;
    prev = r.stamp;
    p.add(r);
    p.gap(2);
  }
  // p2 with self-observations on P's confident entry: the first clears the
  // hysteresis bit, the second allocates
  prev = 0;
  for (int i = 0; i < 3; i++) {
    Record r;
    r.hash = p2;
    r.va = 0x300000 + 0x40 * i;
    r.value = 0x300000 + 0x40 * (i + 1);
    r.stamp = p.next_stamp();
    r.obs_valid = (i > 0);
    r.obs_hash = p2;
    r.obs_stamp = prev;
    prev = r.stamp;
    p.add(r);
    p.gap(2);
  }
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);
  c.expect(bench.got_cnt.purge == 4, "purges", bench.got_cnt.purge, 4);
  c.expect(bench.got_cnt.allocated == 3, "allocations", bench.got_cnt.allocated, 3);
  return c.fails;
}

static int test_flip(Bench &bench) {
  Check c{"chain-select flip"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  uint16_t s;
  std::mt19937_64 rng(11);
  for (int i = 0; i < 14; i++) {
    s = p.producer(P, 0x100 + 8 * i, 0x8000 + 0x40 * i);
    p.gap(1);
    uint64_t va = (i < 7) ? 0x8000 + 0x40 * i + 0x10 : (rng() & 0xffffffffff0ull);
    p.consumer(C, va, P, s);
    p.gap(2);
  }
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);
  // Q reaches 3 by instance 6; mismatches at 7, 8 and 9 are applied by ops 8, 9 and 10
  c.expect(bench.got[1].flip.size() >= 1 && bench.got[1].flip[0] == (C & 255), "first flip index",
           bench.got[1].flip.empty() ? -1 : bench.got[1].flip[0], C & 255);
  c.expect(m.out[1].flip.size() == 4, "reference flip count", m.out[1].flip.size(), 4);
  return c.fails;
}

// four flips per op from two producers of one bank overrun the eight-entry flip queue
static int test_flip_overflow(Bench &bench) {
  Check c{"flip queue overflow"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  const uint16_t producers[2] = {P, Q};
  const uint16_t consumers[2][4] = {{0x4562, 0x4664, 0x4766, 0x4868},
                                    {0x5a72, 0x5b74, 0x5c76, 0x5d78}};
  std::mt19937_64 rng(23);
  for (int i = 0; i < 24; i++) {
    uint16_t s[2];
    for (int k = 0; k < 2; k++) s[k] = p.producer(producers[k], 0x100 + 8 * i, 0x8000 + 0x40 * i);
    for (int k = 0; k < 2; k++)
      for (int j = 0; j < 4; j++)
        p.consumer(consumers[k][j], rng() & 0xffffffffff0ull, producers[k], s[k]);
  }
  feed(m, p);
  bench.run(p);
  compare(c, bench, m, false, true);
  size_t expected = m.out[1].flip.size();
  c.expect(expected >= 64, "reference flips", expected, 64);
  c.expect(bench.got_cnt.flip_drop > 0, "flips lost to the full queue", bench.got_cnt.flip_drop, 0);
  c.expect(bench.got[1].flip.size() + bench.got_cnt.flip_drop == expected, "flips kept and lost",
           bench.got[1].flip.size() + bench.got_cnt.flip_drop, expected);
  return c.fails;
}

static int test_runahead(Bench &bench) {
  Check c{"run-ahead, proven flag and K steps"};
  Config cfg = base_config();
  cfg.runahead_en = true;
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  const int index = P & 511;
  uint16_t s;
  int i = 0;
  auto iteration = [&](int count) {
    for (int n = 0; n < count; n++, i++) {
      s = p.producer(P, 0x6000 + 8 * i, 100 + 7 * i, true, 8);
      p.gap(1);
      p.consumer(C, 0x40000 + 8 * (100 + 7 * i), P, s);
      p.gap(2);
    }
  };
  iteration(7);
  p.event(index, 2);  // word: run-ahead proven
  iteration(2);
  p.event(index, 0);  // late: K steps to 2
  iteration(2);
  p.event(index, 1);  // duplicate: K steps to 3, proof withdrawn
  iteration(2);
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);
  // instances 5 and 6 use K = 1, after the late event K = 2, after the duplicate K = 3
  const int distance[8] = {8, 8, 8, 8, 16, 16, 24, 24};
  c.expect(bench.got[1].alloc.size() == 8, "run-ahead allocations", bench.got[1].alloc.size(), 8);
  for (size_t j = 0; j < bench.got[1].alloc.size() && j < 8; j++) {
    long long d = (long long)(bench.got[1].alloc[j].va - (0x6000 + 8 * (5 + j)));
    c.expect(d == distance[j], "run-ahead distance", d, distance[j]);
  }
  // direct candidates stop while the run-ahead is proven
  c.expect(bench.got[1].cand.size() == 4, "direct candidates", bench.got[1].cand.size(), 4);
  return c.fails;
}

static int test_hop(Bench &bench) {
  Check c{"hop allocation, grant and hop line"};
  Config cfg = base_config();
  cfg.hop_en = true;
  int fails = 0;
  for (int mode = 0; mode < 2; mode++) {
    Config k = cfg;
    k.hop_active[P & 511] = (mode > 0);
    bench.reset(k);
    Model m;
    m.cfg = k;
    Program p;
    uint64_t node = 0x200000;
    uint16_t prev = 0;
    for (int i = 0; i < 10; i++) {
      Record r;
      r.hash = P;
      r.va = node;
      r.value = node + 0x100;
      r.stamp = p.next_stamp();
      r.obs_valid = (i > 0);
      r.obs_hash = P;
      r.obs_stamp = prev;
      prev = r.stamp;
      p.add(r);
      p.cycle();
      p.consumer(C, node + 0x100 + 0x20, P, r.stamp);  // same line as the next node
      p.consumer(D, node + 0x100 + 0x100000, P, r.stamp);
      node += 0x100;
      p.gap(2);
    }
    feed(m, p);
    bench.run(p);
    compare(c, bench, m);
    int kinds[3] = {};
    for (auto &a : bench.got[1].alloc) kinds[a.kind & 3]++;
    if (mode == 0) c.expect(kinds[1] > 0, "no hop allocation");
    if (mode == 1) c.expect(kinds[1] == 0 && kinds[2] > 0, "no grant while a chase runs");
    // with a chase running or starting, only the far consumer D may leave
    for (auto &x : bench.got[1].cand) c.expect(x.va >= 0x300000, "candidate in the hop line", x.va);
    c.expect(!bench.got[1].cand.empty(), "no candidate of the far consumer");
    fails += c.fails;
    c.fails = 0;
  }
  return fails;
}

static int test_context_switch(Bench &bench) {
  Check c{"context switch"};
  Config cfg = base_config();
  bench.reset(cfg);
  Program p;
  uint64_t node = 0x300000;
  uint16_t prev = 0;
  int switch_at = 0;
  uint64_t switch_line = 0;
  for (int i = 0; i < 112; i++) {
    Record r;
    r.hash = P;
    r.va = node;
    r.value = node + 0x40;
    r.stamp = p.next_stamp();
    r.obs_valid = (i > 0);
    r.obs_hash = P;
    r.obs_stamp = prev;
    prev = r.stamp;
    node += 0x40;
    if (i == 100) {
      p.cycle();
      switch_at = int(p.steps.size());  // this group belongs to the new context
      switch_line = r.va >> 6;
    }
    p.add(r);
  }
  p.gap(10);
  uint64_t base = bench.now;
  bench.run(p, 20, switch_at);
  int after = 0;
  for (auto &a : bench.activity)
    if (a.first >= base + switch_at) after++;
  c.expect(bench.bad_gen == 0, "output of the old generation after the switch", bench.bad_gen, 0);
  c.expect(after > 0, "no output from the records of the new context");
  bool probed = false;
  for (auto &x : bench.got[1].probe) probed |= (x.line == switch_line);
  c.expect(probed, "no op for the record retiring in the switch cycle");
  c.expect(bench.got_cnt.queue_drop > 0, "queue did not fill before the switch");
  return c.fails;
}

// Ops queued behind a self-link burst when the context switches. They drain, train against the
// observations they saw before the switch, and every candidate they would have sent is counted
// stale. Ops of the new context see none of the old observations.
static int test_switch_drain(Bench &bench) {
  Check c{"ops draining across a context switch"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  uint64_t node = 0x400000;
  uint16_t prev = 0;
  bool walked = false;
  auto hop = [&]() {
    Record r;
    r.hash = P;
    r.va = node;
    r.value = node + 0x40;
    r.stamp = p.next_stamp();
    r.obs_valid = walked;
    r.obs_hash = P;
    r.obs_stamp = prev;
    prev = r.stamp;
    walked = true;
    node += 0x40;
    p.add(r);
  };
  auto q_value = [](int i) { return uint64_t(0x90000 + 0x100 * i); };
  int qi = 0;
  uint16_t qs = 0;
  auto q_instance = [&](bool consumers) {
    qs = p.producer(Q, 0xa000 + 8 * qi, q_value(qi));
    p.cycle();
    if (consumers) {
      p.consumer(C, q_value(qi) + 0x20, Q, qs);
      p.consumer(D, 4 * q_value(qi) + 0x3000, Q, qs);
    }
    qi++;
  };

  // training at a gentle rate
  for (int i = 0; i < 10; i++) {
    hop();
    p.gap(1);
    q_instance(true);
    p.gap(2);
  }

  // two self-link ops a cycle fill the bank queue, then Q with a changed consumer address
  // waits behind them, and the switch comes while they drain
  for (int i = 0; i < 8; i++) hop();
  p.cycle();
  q_instance(false);
  p.cycle();
  p.consumer(C, q_value(qi - 1) + 0x60, Q, qs);
  p.consumer(D, 4 * q_value(qi - 1) + 0x3000, Q, qs);
  for (int i = 0; i < 4; i++) hop();
  q_instance(false);
  p.consumer(C, q_value(qi - 1) + 0x60, Q, qs);
  p.cycle();
  int switch_at = int(p.steps.size());

  // the new context: Q's next op must not see the observation left from the old one
  hop();
  p.gap(1);
  for (int i = 0; i < 6; i++) {
    q_instance(true);
    p.gap(1);
    hop();
    p.gap(2);
  }

  feed(m, p, switch_at);
  size_t old_count[2] = {0, 0};
  {
    Model before;
    before.cfg = cfg;
    Program head = p;
    head.steps.resize(switch_at);
    feed(before, head);
    for (int b = 0; b < 2; b++) old_count[b] = before.out[b].cand.size();
  }
  bench.run(p, 80, switch_at);

  uint64_t stale_expected = 0;
  for (int b = 0; b < 2; b++) {
    std::vector<Cand> got_old, got_new;
    for (size_t i = 0; i < bench.got[b].cand.size(); i++) {
      if (bench.got_cand_gen[b][i] == 0)
        got_old.push_back(bench.got[b].cand[i]);
      else
        got_new.push_back(bench.got[b].cand[i]);
    }
    std::vector<Cand> exp_old(m.out[b].cand.begin(), m.out[b].cand.begin() + old_count[b]);
    std::vector<Cand> exp_new(m.out[b].cand.begin() + old_count[b], m.out[b].cand.end());
    stale_expected += subsequence(c, "old-context candidate", b, got_old, exp_old);
    same_list(c, "new-context candidate", b, got_new, exp_new, show_cand);
    same_list(c, "chain-select flip", b, bench.got[b].flip, m.out[b].flip, show_int);
  }
  printf("  switch_drain: %zu old-context candidates, %llu counted stale\n",
         old_count[0] + old_count[1], (unsigned long long)bench.got_cnt.stale);
  c.expect(bench.got_cnt.stale == stale_expected, "DROP_STALE against the lost old candidates",
           bench.got_cnt.stale, stale_expected);
  c.expect(stale_expected >= 4, "too few candidates caught by the switch", stale_expected, 4);
  c.expect(bench.got_cnt.purge == m.cnt.purge, "OB purge count", bench.got_cnt.purge, m.cnt.purge);
  c.expect(bench.got_cnt.expire == m.cnt.expire, "OB expire count", bench.got_cnt.expire,
           m.cnt.expire);
  c.expect(bench.got_cnt.recognized == m.cnt.recognized, "recognized count",
           bench.got_cnt.recognized, m.cnt.recognized);
  c.expect(bench.got_cnt.allocated == m.cnt.allocated, "links allocated count",
           bench.got_cnt.allocated, m.cnt.allocated);
  c.expect(bench.got_cnt.queue_drop == 0, "link queue drops", bench.got_cnt.queue_drop, 0);
  c.expect(bench.got_cnt.direct_drop == 0, "direct buffer drops", bench.got_cnt.direct_drop, 0);
  c.expect(bench.bad_gen == 0, "outputs of an old generation", bench.bad_gen, 0);
  return c.fails;
}

static int test_ob_expire(Bench &bench) {
  Check c{"full observation buffer"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  auto producer_hash = [](int i) { return uint16_t(0x2400 + 0x13 * i); };
  auto consumer_hash = [](int i) { return uint16_t(0x61c0 + i); };
  auto consumer_va = [](int i) { return uint64_t(0x500000 + 0x40 * i); };
  uint16_t stamp[24];

  // sixteen observations of producers that do not retire again yet
  for (int i = 0; i < 16; i++) {
    stamp[i] = p.next_stamp();
    p.consumer(consumer_hash(i), consumer_va(i), producer_hash(i), stamp[i]);
  }
  p.cycle();

  // a replacement moves observation 5 to the young end and expires nothing
  p.consumer(consumer_hash(5), consumer_va(5) + 8, producer_hash(5), stamp[5]);
  p.cycle();

  // two pushes per cycle into the full buffer
  for (int i = 16; i < 22; i++) {
    stamp[i] = p.next_stamp();
    p.consumer(consumer_hash(i), consumer_va(i), producer_hash(i), stamp[i]);
  }
  p.cycle();

  // one push on lane 1 only, then one on lane 0 only
  Record plain;
  plain.hash = 0x61f0;
  plain.va = 0x580000;
  plain.stamp = p.next_stamp();
  p.add(plain);
  stamp[22] = p.next_stamp();
  p.consumer(consumer_hash(22), consumer_va(22), producer_hash(22), stamp[22]);
  p.cycle();
  stamp[23] = p.next_stamp();
  p.consumer(consumer_hash(23), consumer_va(23), producer_hash(23), stamp[23]);
  p.cycle();
  p.gap(4);

  // a producer whose observation is left allocates, and its next instance hits and probes
  for (int round = 0; round < 2; round++)
    for (int i = 0; i < 24; i++) {
      p.producer(producer_hash(i), 0x700000 + 0x100000 * round + 0x40 * i, 0x1000 + i);
      p.gap(2);
    }
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);

  std::set<int> kept;
  for (int b = 0; b < 2; b++)
    for (auto &x : bench.got[b].probe) kept.insert(x.index);
  std::set<int> want;
  for (int b = 0; b < 2; b++)
    for (auto &x : m.out[b].probe) want.insert(x.index);
  c.expect(kept == want, "surviving producers", kept.size(), want.size());
  c.expect(m.cnt.expire == 8 && want.size() == 16 && want.count(producer_hash(5) & 511) == 1 &&
               want.count(producer_hash(8) & 511) == 0,
           "reference expiry", m.cnt.expire, 8);
  return c.fails;
}

// an op that misses frees the observations it sees, and the writes after it
// find free entries in a buffer that was full
static int test_miss_purge(Bench &bench) {
  Check c{"purge by a missing op"};
  Config cfg = base_config();
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  const uint16_t p2 = P ^ 0x2a00;  // same index as P, other tag
  auto silent_hash = [](int i) { return uint16_t(0x2400 + 0x13 * i); };
  auto silent_stamp = [](int i) { return uint16_t(0x300 + i); };
  auto silent = [&](int i) {
    p.consumer(uint16_t(0x61c0 + i), 0x500000 + 0x40 * i, silent_hash(i), silent_stamp(i));
  };
  const uint16_t cons[4] = {C, 0x4566, 0x456a, 0x456e};

  // four observations of P's first instance and twelve of silent producers fill the buffer
  uint16_t s = p.producer(P, 0x9000, 0x40000000);
  p.cycle();
  for (int i = 0; i < 4; i++) p.consumer(cons[i], 0x40000018 + 0x100 * i, P, s);
  for (int i = 0; i < 12; i++) silent(i);
  p.gap(2);

  // P's next op allocates and frees the four; a consumer in its own group and
  // three observations of the next cycle take their places
  s = p.producer(P, 0x9008, 0x40000040);
  p.consumer(C, 0x40000058, P, s);
  p.cycle();
  for (int i = 12; i < 15; i++) silent(i);
  p.gap(2);

  // P trains on C until it is confident
  for (int i = 2; i < 7; i++) {
    s = p.producer(P, 0x9000 + 8 * i, 0x40000000 + 0x40 * i);
    p.cycle();
    p.consumer(C, 0x40000018 + 0x40 * i, P, s);
    p.gap(2);
  }
  p.producer(P, 0x9038, 0x400001c0);
  p.gap(2);

  // an op of p2 on P's confident entry only clears the hysteresis bit and
  // frees the observation it sees, which the observation in its group replaces
  s = p.producer(p2, 0x9100, 0x50000000);
  p.cycle();
  p.consumer(D, 0x50000020, p2, s);
  p.gap(2);
  p.producer(p2, 0x9108, 0x50000040);
  silent(15);
  p.gap(2);

  // every silent producer still finds its observation, allocates and frees it
  for (int i = 0; i < 16; i++) {
    p.producer(silent_hash(i), 0x700000 + 0x40 * i, 0x1000 + i);
    p.gap(2);
  }
  feed(m, p);
  bench.run(p);
  compare(c, bench, m);
  c.expect(m.cnt.purge == 21 && m.cnt.expire == 0 && m.cnt.allocated == 17, "reference counts",
           m.cnt.purge, 21);
  c.expect(bench.got_cnt.purge == 21, "DROP_OB_PURGE", bench.got_cnt.purge, 21);
  c.expect(bench.got_cnt.expire == 0, "DROP_OB_EXPIRE", bench.got_cnt.expire, 0);
  c.expect(bench.got_cnt.allocated == 17, "allocations", bench.got_cnt.allocated, 17);
  c.expect(!bench.got[1].cand.empty(), "no candidate of the trained producer");
  return c.fails;
}

struct Producer {
  uint16_t hash;
  bool self;
  int self_alpha;
  int64_t self_beta;
  std::vector<uint16_t> cons;
  std::vector<int> alpha;
  std::vector<int64_t> beta;
  std::vector<bool> fp;
  uint64_t value;
  uint64_t step;
  bool conf;
  int32_t stride;
  uint16_t last_stamp;
  uint64_t last_value;
  uint64_t va;
};

static int test_random(Bench &bench) {
  Check c{"random traffic, seed 20261"};
  std::mt19937_64 rng(20261);
  Config cfg;
  cfg.hop_en = true;
  cfg.runahead_en = true;
  cfg.k_limit = 6;
  std::vector<Producer> prods;
  for (int i = 0; i < 5; i++) {
    Producer pr{};
    pr.hash = uint16_t(rng());
    pr.self = (rng() % 3) == 0;
    pr.self_alpha = 0;
    pr.self_beta = 8 * (rng() % 4);
    int n = 1 + rng() % 2;
    for (int k = 0; k < n; k++) {
      pr.cons.push_back(uint16_t(rng()) | 0x8000);
      pr.alpha.push_back(rng() % 4);
      int64_t b = int64_t(rng() % 0x100000) - 0x80000;
      if (rng() % 6 == 0) b = (int64_t(1) << 47) - 1 - int64_t(rng() % 0x4000);
      if (rng() % 6 == 0) b = -(int64_t(1) << 47) + 1 + int64_t(rng() % 0x4000);
      pr.beta.push_back(b);
      pr.fp.push_back(rng() % 5 == 0);
    }
    pr.value = 0x10000 + (rng() % 0x10000) * 64;
    pr.step = 8 * (1 + rng() % 16);
    pr.conf = rng() % 2;
    pr.stride = int32_t(8 * (1 + rng() % 8));
    pr.va = 0x100000 * (i + 1);
    cfg.hop_active[pr.hash & 511] = (rng() % 4 == 0);
    prods.push_back(pr);
  }
  bench.reset(cfg);
  Model m;
  m.cfg = cfg;
  Program p;
  struct Pending {
    int delay;
    Record r;
  };
  std::vector<Pending> later;
  for (int it = 0; it < 2500; it++) {
    Producer &pr = prods[rng() % prods.size()];
    bool noise = (rng() % 20) == 0;
    uint64_t v = noise ? rng() : pr.value;
    pr.value += pr.step;
    uint16_t stamp;
    if (rng() % 25 == 0) {
      stamp = p.next_stamp();  // record dropped
    } else {
      Record r;
      r.hash = pr.hash;
      r.value = v;
      r.stamp = stamp = p.next_stamp();
      r.verdict_conf = pr.conf ^ (rng() % 10 == 0);
      r.stride = pr.stride;
      if (pr.self && it > 0) {
        r.obs_valid = true;
        r.obs_hash = pr.hash;
        r.obs_stamp = pr.last_stamp;
        r.va = uint64_t((int64_t(pr.last_value) << pr.self_alpha) + pr.self_beta);
      } else {
        r.va = pr.va;
        pr.va += pr.stride;
      }
      p.add(r);
    }
    pr.last_stamp = stamp;
    pr.last_value = v;
    for (size_t k = 0; k < pr.cons.size(); k++) {
      Record cr;
      cr.hash = pr.cons[k];
      cr.va = uint64_t((int64_t(v) << pr.alpha[k]) + pr.beta[k]);
      if (rng() % 25 == 0) cr.va = rng();
      cr.value = rng();
      cr.is_int = !pr.fp[k];
      cr.obs_valid = true;
      cr.obs_hash = pr.hash;
      cr.obs_stamp = stamp;
      later.push_back({int(rng() % 3), cr});
    }
    // retire consumers whose delay ran out, then idle a little
    std::vector<Pending> keep;
    for (auto &x : later) {
      if (x.delay-- <= 0) {
        if (x.r.is_int) x.r.stamp = p.next_stamp();
        p.add(x.r);
      } else {
        keep.push_back(x);
      }
    }
    later = keep;
    if (rng() % 2) p.cycle();
    if (rng() % 3 == 0) p.gap(1 + rng() % 2);
  }
  feed(m, p);
  bench.run(p, 80);
  compare(c, bench, m, true);
  size_t cands = bench.got[0].cand.size() + bench.got[1].cand.size();
  size_t allocs = bench.got[0].alloc.size() + bench.got[1].alloc.size();
  printf("  random: %zu records in %zu cycles, %zu direct candidates (%llu dropped), "
         "%zu chase allocations, %llu recognized, %llu purged\n",
         (size_t)2500, p.steps.size(), cands, (unsigned long long)bench.got_cnt.direct_drop, allocs,
         (unsigned long long)m.cnt.recognized, (unsigned long long)m.cnt.purge);
  c.expect(cands > 500, "too few candidates in the random run", cands, 500);
  return c.fails;
}

int main(int argc, char **argv) {
  VerilatedContext ctx;
  ctx.commandArgs(argc, argv);
  ctx.randReset(2);
  ctx.fatalOnError(false);
  Bench bench(&ctx);
  struct Test {
    const char *name;
    std::function<int(Bench &)> fn;
  };
  std::vector<Test> tests = {
      {"stamp_pairing", test_pairing},   {"beta48", test_beta48},
      {"beta_range", test_beta_range},   {"stamp_select", test_stamp_select},
      {"self_and_three", test_self_and_three},
      {"back_to_back", test_back_to_back}, {"line_merge", test_line_merge},
      {"slot_replace", test_slot_replace}, {"slot_keep", test_slot_keep},
      {"self_loop", test_self_loop},
      {"hysteresis", test_hysteresis},   {"self_miss", test_self_miss},
      {"flip", test_flip},
      {"flip_overflow", test_flip_overflow},
      {"runahead", test_runahead},       {"hop", test_hop},
      {"context_switch", test_context_switch}, {"switch_drain", test_switch_drain},
      {"random", test_random},
      {"ob_expire", test_ob_expire},
      {"miss_purge", test_miss_purge},
  };
  int passed = 0, failed = 0;
  for (auto &t : tests) {
    int fails = t.fn(bench);
    if (ctx.gotError()) {
      printf("  [%s] FAIL: assertion failed\n", t.name);
      fails++;
      ctx.gotError(false);
    }
    printf("%-16s %s\n", t.name, fails ? "FAIL" : "pass");
    if (fails)
      failed++;
    else
      passed++;
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
