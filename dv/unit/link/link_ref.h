// Reference model of the link table, written from doc/link.rst. It handles
// records one at a time in program order and has no notion of cycles.
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

namespace link_ref {

typedef __int128 wide;

const int kEntries = 512;
const int kSlots = 4;
const int kAlphas = 4;
const int kObEntries = 16;
const int kGenBits = 6;
const int64_t kUnusable = -(int64_t(1) << 47);

struct Record {
  uint16_t hash = 0;
  uint64_t va = 0;
  uint64_t value = 0;
  int funct3 = 3;
  bool is_int = true;
  uint16_t stamp = 0;
  bool obs_valid = false;
  uint16_t obs_hash = 0;
  uint16_t obs_stamp = 0;
  bool verdict_conf = false;
  int32_t stride = 0;
};

struct Cand {
  uint64_t va;
  bool ok;
  uint16_t pf_id;
  bool operator==(const Cand &o) const { return va == o.va && ok == o.ok && pf_id == o.pf_id; }
};

struct Alloc {
  int kind;
  uint16_t index;
  uint64_t va;
  bool ok;
  int funct3;
  int slot_valid;
  int slot_self;
  int alpha[kSlots];
  int64_t beta[kSlots];
  bool operator==(const Alloc &o) const {
    if (kind != o.kind || index != o.index || slot_valid != o.slot_valid) return false;
    if (kind != 2) {
      if (va != o.va || ok != o.ok || funct3 != o.funct3 || slot_self != o.slot_self) return false;
      for (int s = 0; s < kSlots; s++)
        if ((slot_valid >> s & 1) && (alpha[s] != o.alpha[s] || beta[s] != o.beta[s])) return false;
    }
    return true;
  }
};

struct Probe {
  uint16_t index;
  uint64_t line;
  bool operator==(const Probe &o) const { return index == o.index && line == o.line; }
};

struct Notice {
  uint16_t hash;
  bool on;
  bool operator==(const Notice &o) const { return hash == o.hash && on == o.on; }
};

struct Outputs {
  std::vector<Cand> cand;
  std::vector<Alloc> alloc;
  std::vector<Probe> probe;
  std::vector<Notice> notice;
  std::vector<int> flip;
};

struct Counts {
  uint64_t purge = 0, expire = 0, recognized = 0, allocated = 0, queue_drop = 0, direct_drop = 0,
           flip_drop = 0, stale = 0;
};

struct Config {
  bool direct_en = true;
  bool runahead_en = true;
  bool hop_en = true;
  int k_limit = 16;
  bool hop_active[kEntries] = {};
};

struct Slot {
  bool valid = false;
  uint16_t hash = 0;
  int64_t beta[kAlphas] = {};
  int q[kAlphas] = {};
};

struct Entry {
  bool valid = false;
  int tag = 0;
  uint64_t value = 0;
  uint16_t stamp = 0;
  int k = 1;
  bool hyst = false;
  Slot slot[kSlots];
};

struct Obs {
  uint16_t prod_hash;
  uint16_t prod_stamp;
  uint16_t cons_hash;
  uint64_t va;
};

static bool fits64(wide x) { return x >= -(wide(1) << 63) && x < (wide(1) << 63); }

class Model {
 public:
  Config cfg;
  Entry entry[kEntries];
  bool pending[kEntries] = {};
  bool proven[kEntries] = {};
  std::deque<Obs> ob;
  Outputs out[2];
  Counts cnt;

  void event(int index, int kind) {
    if (kind == 0 || kind == 1) pending[index] = true;
    if (kind == 1) proven[index] = false;
    if (kind == 2) proven[index] = true;
  }

  // a context switch drops the waiting observations; the table and its flags stay
  void context_switch() { ob.clear(); }

  void record(const Record &r) {
    bool self = r.obs_valid && r.obs_hash == r.hash;
    int index = r.hash & 511;
    if (r.is_int) {
      bool waiting = self;
      for (auto &o : ob)
        if (o.prod_hash == r.hash) waiting = true;
      if (entry[index].valid || waiting) op(r, self);
    }
    if (r.obs_valid && !self) insert({r.obs_hash, r.obs_stamp, r.hash, r.va});
  }

 private:
  void insert(const Obs &n) {
    for (size_t i = 0; i < ob.size(); i++) {
      if (ob[i].prod_hash == n.prod_hash && ob[i].prod_stamp == n.prod_stamp &&
          ob[i].cons_hash == n.cons_hash) {
        ob.erase(ob.begin() + i);
        ob.push_back(n);
        return;
      }
    }
    if ((int)ob.size() == kObEntries) {
      ob.pop_front();
      cnt.expire++;
    }
    ob.push_back(n);
  }

  static void best(const Slot &s, int &q, int &alpha) {
    q = -1;
    alpha = 0;
    for (int a = 0; a < kAlphas; a++)
      if (s.q[a] > q) {
        q = s.q[a];
        alpha = a;
      }
  }

  void op(const Record &r, bool self) {
    int index = r.hash & 511;
    int tag = r.hash >> 9;
    int bank = r.hash & 1;
    Entry &e = entry[index];
    bool hit = e.valid && e.tag == tag;
    Outputs &o = out[bank];

    // candidate observations, own first, then newest first
    std::vector<Obs> cands;
    std::vector<int> from_ob;
    if (self) {
      cands.push_back({r.hash, r.obs_stamp, r.hash, r.va});
      from_ob.push_back(0);
    }
    int ob_cands = 0;
    for (int i = (int)ob.size() - 1; i >= 0; i--)
      if (ob[i].prod_hash == r.hash) {
        cands.push_back(ob[i]);
        from_ob.push_back(1);
        ob_cands++;
      }

    bool pred[kSlots] = {};
    int pred_alpha[kSlots] = {};
    int64_t pred_beta[kSlots] = {};
    uint64_t pred_va[kSlots] = {};
    bool pred_ok[kSlots] = {};
    bool pred_self[kSlots] = {};

    if (hit) {
      // the observations of the entry's stamp, own first and then newest, four at most
      std::vector<Obs> applied;
      int applied_ob = 0;
      for (size_t c = 0; c < cands.size() && applied.size() < (size_t)kSlots; c++)
        if (cands[c].prod_stamp == e.stamp) {
          applied.push_back(cands[c]);
          applied_ob += from_ob[c];
        }
      for (int i = (int)ob.size() - 1; i >= 0; i--)
        if (ob[i].prod_hash == r.hash) ob.erase(ob.begin() + i);
      cnt.purge += ob_cands - applied_ob;
      if (self && cands[0].prod_stamp != e.stamp) cnt.purge++;

      if (pending[index]) {
        e.k = std::min(e.k + 1, cfg.k_limit);
        pending[index] = false;
      }

      Slot old[kSlots];
      int best_q[kSlots], best_a[kSlots];
      for (int s = 0; s < kSlots; s++) {
        old[s] = e.slot[s];
        best(old[s], best_q[s], best_a[s]);
      }

      // consumers to slots
      int slot_of[kSlots];
      bool taken[kSlots] = {};
      for (size_t c = 0; c < applied.size(); c++) {
        slot_of[c] = -1;
        for (int s = 0; s < kSlots; s++)
          if (old[s].valid && old[s].hash == applied[c].cons_hash) slot_of[c] = s;
        if (slot_of[c] >= 0) taken[slot_of[c]] = true;
      }
      int newcomer = -1;
      for (size_t c = 0; c < applied.size(); c++)
        if (slot_of[c] < 0) {
          if (newcomer < 0)
            newcomer = c;
          else
            cnt.purge++;
        }
      int victim = -1;
      if (newcomer >= 0) {
        for (int s = 0; s < kSlots && victim < 0; s++)
          if (!old[s].valid && !taken[s]) victim = s;
        if (victim < 0) {
          int low = 99;
          for (int s = 0; s < kSlots; s++)
            if (!taken[s] && best_q[s] < low) {
              low = best_q[s];
              victim = s;
            }
        }
        slot_of[newcomer] = victim;
      }

      int obs_of[kSlots] = {-1, -1, -1, -1};
      for (size_t c = 0; c < applied.size(); c++)
        if (slot_of[c] >= 0) obs_of[slot_of[c]] = c;

      bool equal[kSlots][kAlphas] = {};
      for (int s = 0; s < kSlots; s++) {
        int c = obs_of[s];
        if (c < 0) continue;
        Slot &n = e.slot[s];
        bool is_new = (s == victim);
        bool any_recognized = false;
        for (int a = 0; a < kAlphas; a++) {
          wide bi = wide(int64_t(applied[c].va)) - (wide(int64_t(e.value)) << a);
          bool ok = bi > -(wide(1) << 47) && bi < (wide(1) << 47);
          if (is_new) {
            n.q[a] = 0;
            n.beta[a] = ok ? int64_t(bi) : kUnusable;
            continue;
          }
          equal[s][a] = ok && int64_t(bi) == old[s].beta[a];
          if (equal[s][a]) {
            if (old[s].q[a] >= 2) any_recognized = true;
            n.q[a] = std::min(old[s].q[a] + 1, 3);
          } else {
            n.q[a] = std::max(old[s].q[a] - 1, 0);
            n.beta[a] = ok ? int64_t(bi) : kUnusable;
          }
        }
        if (is_new) {
          n.valid = true;
          n.hash = applied[c].cons_hash;
        } else {
          if (any_recognized) cnt.recognized++;
          bool zero = true;
          for (int a = 0; a < kAlphas; a++)
            if (n.q[a] != 0) zero = false;
          if (zero) o.flip.push_back(old[s].hash & 255);
        }
      }

      // predictions on the entry as read
      for (int s = 0; s < kSlots; s++) {
        int a = best_a[s];
        pred[s] = old[s].valid && s != victim && best_q[s] >= 2 && old[s].beta[a] != kUnusable &&
                  (obs_of[s] < 0 || equal[s][a]);
        pred_alpha[s] = a;
        pred_beta[s] = old[s].beta[a];
        wide sum = (wide(int64_t(r.value)) << a) + wide(old[s].beta[a]);
        pred_va[s] = uint64_t(sum);
        pred_ok[s] = fits64(sum);
        pred_self[s] = old[s].valid && old[s].hash == r.hash;
      }

      bool confident = false;
      for (int s = 0; s < kSlots; s++)
        for (int a = 0; a < kAlphas; a++)
          if (e.slot[s].valid && e.slot[s].q[a] >= 2) confident = true;
      e.value = r.value;
      e.stamp = r.stamp;
      e.hyst = confident;
    } else if (!cands.empty()) {
      // a miss applies nothing and purges every observation it sees, its own
      // self-observation included
      for (int i = (int)ob.size() - 1; i >= 0; i--)
        if (ob[i].prod_hash == r.hash) ob.erase(ob.begin() + i);
      cnt.purge += ob_cands;
      if (self) cnt.purge++;
      if (e.valid && e.hyst) {
        e.hyst = false;
      } else {
        e = Entry();
        e.valid = true;
        e.tag = tag;
        e.value = r.value;
        e.stamp = r.stamp;
        e.k = 1;
        cnt.allocated++;
        pending[index] = false;
        proven[index] = false;
      }
    }

    // run-ahead, hop and grant
    bool any_pred = false;
    for (int s = 0; s < kSlots; s++) any_pred |= pred[s];
    bool conf = r.verdict_conf;
    bool runahead = cfg.runahead_en && conf && any_pred;
    if (conf) o.notice.push_back({r.hash, runahead});
    int self_slot = -1;
    for (int s = 0; s < kSlots; s++)
      if (self_slot < 0 && pred[s] && pred_self[s]) self_slot = s;
    bool hop_try = cfg.hop_en && self_slot >= 0 && !conf;
    bool hop = hop_try && !cfg.hop_active[index];
    bool grant = hop_try && cfg.hop_active[index];
    if (runahead || hop || grant) {
      Alloc a{};
      a.kind = runahead ? 0 : hop ? 1 : 2;
      a.index = index;
      a.funct3 = r.funct3;
      if (runahead) {
        int k = std::min(e.k, cfg.k_limit);
        wide ahead = wide(int64_t(r.va)) + wide(k) * wide(r.stride);
        a.va = uint64_t(ahead);
        a.ok = fits64(ahead);
      } else {
        a.va = pred_va[self_slot];
        a.ok = pred_ok[self_slot];
      }
      for (int s = 0; s < kSlots; s++) {
        if (pred[s]) a.slot_valid |= 1 << s;
        if (pred[s] && pred_self[s]) a.slot_self |= 1 << s;
        a.alpha[s] = pred_alpha[s];
        a.beta[s] = pred_beta[s];
      }
      o.alloc.push_back(a);
    }

    // direct candidates, one per line
    if (cfg.direct_en && !(runahead && proven[index])) {
      bool kill = self_slot >= 0 && (cfg.hop_active[index] || hop);
      uint64_t kill_line = kill ? pred_va[self_slot] >> 6 : 0;
      for (int s = 0; s < kSlots; s++) {
        if (!pred[s]) continue;
        uint64_t line = pred_va[s] >> 6;
        bool keep = !(kill && line == kill_line);
        for (int t = 0; t < s; t++)
          if (pred[t] && (pred_va[t] >> 6) == line) keep = false;
        if (keep) o.cand.push_back({pred_va[s], pred_ok[s], uint16_t(0x800 | index << 2 | s)});
      }
    }

    if (hit) o.probe.push_back({uint16_t(index), r.va >> 6});
  }
};

}  // namespace link_ref
