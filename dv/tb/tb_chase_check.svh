// chase needs: every hop read and every run-ahead read and consumer prefetch the model computes

localparam int NeedHopRead = 0;
localparam int NeedRunaheadRead = 1;
localparam int NeedRunaheadConsumer = 2;
localparam int NeedHopConsumer = 3;
localparam int NeedKinds = 4;
localparam int NeedReadWindow = 2 * `MPF_CHASE_TIMEOUT;
localparam int NeedConsumerWindow = 3 * `MPF_CHASE_TIMEOUT;
localparam int NeedLookback = 4096;
localparam int ValueBufferLines = 4;
localparam int BusyBefore = 64;
localparam int BusyAfter = 24;
// a request of a consumer's line this soon after the word arrived can still reach the filter
// before the consumer prefetch does
localparam int WordToFilter = 16;
localparam int LineHistory = 8;

import "DPI-C" function longint mpf_model_chase_op();

typedef struct {
  int kind;
  int producer;
  int pf_id;
  longint line;
  longint source_line;
  bit source_filtered;
  bit source_buffered;
  bit prefetched;
  longint requests_then;
  longint unsigned va;
  longint op;
  longint run;
  longint start;
  longint deadline;
} chase_need_t;

chase_need_t need_open_read[$];
chase_need_t need_open_consumer[$];
longint need_total[NeedKinds];
longint need_before[NeedKinds];
longint need_issued[NeedKinds];
longint need_unmet[NeedKinds];
longint need_filtered[NeedKinds];
longint need_disabled[NeedKinds];
longint need_errored[NeedKinds];
longint need_behind = 0;
longint need_behind_consumer = 0;
longint need_dropped_open = 0;
longint need_last_read[longint];
longint need_last_prefetch[longint];
// the last cycles in which each line was requested, answered and answered with an error
localparam int LineRequested = 0;
localparam int LineAnswered = 1;
localparam int LineErrored = 2;
localparam int LineRequestIndex = 3;
localparam int LineAnswerIndex = 4;
localparam int LineKinds = 8;
longint line_history[longint][$];
longint requests_seen = 0;
longint returned_lines[$];
string need_name[NeedKinds] = '{"hop read", "run-ahead read", "run-ahead consumer", "hop consumer"};

// open needs, unmet needs and issued consumer prefetches of each op, and the counted endings
// that the unmet needs call for
int op_open[longint];
int op_unmet[longint];
bit op_consumer_issued[longint];
longint op_run[longint];
longint need_endings = 0;
// ops whose unmet read met a prefetch of its line in the filter window, and their endings
bit op_prefetched[longint];
bit op_read_unmet[longint];
longint need_endings_prefetched = 0;

// run-ahead ops that left everything unmet, per run, and the skips the run's K steps allow
longint run_unmet[longint];
longint run_prefetched[longint];
longint run_skips_used = 0;

// cycles in which a hop chase of each producer may have ended on a read that met the filter
// or was answered with an error, which also loses the reads of the nodes after it
longint hop_cut[int][$];

// per hop producer, the lines of its last needs and the times its chase was busy on them
typedef struct {
  longint opens;
  longint closes;
} busy_t;

longint walk_lines[int][$];
longint walk_cycles[int][$];
busy_t walk_busy[int][$];
longint walk_last_read[int];

// value reads with the count of instructions retired when each was sent
longint vread_log_line[$];
longint vread_log_insns[$];

// recent hop ops, value reads, walks and answers, for the reference walk check
localparam int EvidenceDepth = 1024;
longint hop_op_cycle[$];
longint unsigned hop_op_next[$];
longint vread_cycle[$];
longint vread_line[$];
longint walk_cycle[$];
longint walk_page[$];
longint answer_cycle[$];
longint answer_line[$];

// run-ahead ops for the check that K steps up when a read is late
typedef struct {
  longint at;
  bit boundary;
  bit ahead;
  bit late;
  int k_limit;
} runahead_op_t;

typedef struct {
  longint run;
  int index;
  longint at;
  longint line;
} late_probe_t;

runahead_op_t run_ops[longint][$];
late_probe_t late_probes[$];
longint run_last_at[longint];
longint run_last_line[longint];
longint vread_open[longint];
localparam int LateAfter = 8;
localparam int LateBefore = 64;
localparam int StepLatency = 64;
localparam int StuckOps = 8;
localparam int StepLimit = 8;

function automatic void need_reset();
  need_open_read.delete();
  need_open_consumer.delete();
  need_last_read.delete();
  need_last_prefetch.delete();
  line_history.delete();
  returned_lines.delete();
  vread_log_line.delete();
  vread_log_insns.delete();
  hop_op_cycle.delete();
  hop_op_next.delete();
  vread_cycle.delete();
  vread_line.delete();
  walk_cycle.delete();
  walk_page.delete();
  answer_cycle.delete();
  answer_line.delete();
  need_total = '{default: 0};
  need_before = '{default: 0};
  need_issued = '{default: 0};
  need_unmet = '{default: 0};
  need_filtered = '{default: 0};
  need_disabled = '{default: 0};
  need_errored = '{default: 0};
  need_dropped_open = 0;
  need_behind = 0;
  need_behind_consumer = 0;
  op_open.delete();
  op_unmet.delete();
  op_consumer_issued.delete();
  op_run.delete();
  need_endings = 0;
  op_prefetched.delete();
  op_read_unmet.delete();
  need_endings_prefetched = 0;
  run_unmet.delete();
  run_prefetched.delete();
  run_skips_used = 0;
  hop_cut.delete();
  run_ops.delete();
  late_probes.delete();
  run_last_at.delete();
  run_last_line.delete();
  vread_open.delete();
  walk_lines.delete();
  walk_cycles.delete();
  walk_busy.delete();
  walk_last_read.delete();
endfunction

// a context switch, flush or reset drops the chase state the needs came from, so open needs
// are set aside and reported
function automatic void need_abandon(bit clear_buffer);
  need_dropped_open += need_open_read.size() + need_open_consumer.size();
  need_open_read.delete();
  need_open_consumer.delete();
  foreach (op_open[op]) op_settle(op);
  op_open.delete();
  op_unmet.delete();
  op_consumer_issued.delete();
  op_run.delete();
  op_prefetched.delete();
  op_read_unmet.delete();
  run_last_at.delete();
  run_last_line.delete();
  late_probes.delete();
  vread_open.delete();
  if (clear_buffer) returned_lines.delete();
endfunction

function automatic void evidence_walk(longint page);
  walk_cycle.push_back(cycle);
  walk_page.push_back(page);
  if (walk_cycle.size() > EvidenceDepth) begin
    void'(walk_cycle.pop_front());
    void'(walk_page.pop_front());
  end
endfunction

function automatic longint line_key(int what, longint line);
  return (line << 3) | longint'(what);
endfunction

function automatic void line_note(int what, longint line, longint value = cycle);
  longint key = line_key(what, line);
  line_history[key].push_back(value);
  while (line_history[key].size() > LineHistory) void'(line_history[key].pop_front());
endfunction

// Another request of the line reached the filter before a consumer prefetch on the word
// answered in cycle at, when the request was accepted by then plus WordToFilter cycles and
// is one of the FilterWindow requests before the answer's.
function automatic bit line_filtered_at(longint line, longint at, longint requests_then);
  longint cycles = line_key(LineRequested, line);
  longint indices = line_key(LineRequestIndex, line);
  if (!line_history.exists(cycles)) return 1'b0;
  foreach (line_history[cycles][i])
  if (line_history[cycles][i] <= at + WordToFilter &&
        line_history[indices][i] > requests_then - FilterWindow)
    return 1'b1;
  return 1'b0;
endfunction

// some cycle of the line's history lies in [from, to]
function automatic bit line_within(int what, longint line, longint from, longint to);
  longint key = line_key(what, line);
  if (!line_history.exists(key)) return 1'b0;
  foreach (line_history[key][i])
  if (line_history[key][i] >= from && line_history[key][i] <= to) return 1'b1;
  return 1'b0;
endfunction

function automatic void need_returned(longint line);
  answer_cycle.push_back(cycle);
  answer_line.push_back(line);
  if (answer_cycle.size() > EvidenceDepth) begin
    void'(answer_cycle.pop_front());
    void'(answer_line.pop_front());
  end
  returned_lines.push_back(line);
  while (returned_lines.size() > ValueBufferLines) void'(returned_lines.pop_front());
  line_note(LineAnswered, line);
  line_note(LineAnswerIndex, line, requests_seen);
  vread_open.delete(line);
endfunction

function automatic void need_error_answer(longint line);
  line_note(LineErrored, line);
  foreach (walk_lines[producer])
  foreach (walk_lines[producer][i])
  if (walk_lines[producer][i] == line) hop_cut_note(producer, cycle);
  vread_open.delete(line);
endfunction

function automatic void need_request(bit [1:0] req_type, bit [49:0] line, bit [11:0] pf_id);
  line_note(LineRequested, longint'(line));
  line_note(LineRequestIndex, longint'(line), ++requests_seen);
  if (req_type == `MPF_REQ_VREAD) begin
    need_last_read[longint'(line)] = cycle;
    vread_open[longint'(line)] = cycle;
    vread_log_line.push_back(longint'(line));
    vread_log_insns.push_back(insns_driven);
    vread_cycle.push_back(cycle);
    vread_line.push_back(longint'(line));
    if (vread_cycle.size() > EvidenceDepth) begin
      void'(vread_cycle.pop_front());
      void'(vread_line.pop_front());
    end
    walk_note_read(longint'(line));
  end else if (req_type == `MPF_REQ_PF_L2) begin
    need_last_prefetch[prefetch_key(longint'(line), int'(pf_id))] = cycle;
  end
endfunction

// A read of a line the producer has already loaded shows its chase working behind it. The
// chase is taken as busy from the translation before such a read to the use of its word, and
// across the gap to its next such read when that gap is within two CHASE_TIMEOUT periods.
function automatic void walk_note_read(longint line);
  foreach (walk_lines[producer]) begin
    foreach (walk_lines[producer][i]) begin
      busy_t busy;
      if (walk_lines[producer][i] != line || walk_cycles[producer][i] < cycle - NeedReadWindow)
        continue;
      if (verbose) $display("BUSY @%0d producer %0d line 0x%0h", cycle, producer, line);
      busy.opens  = cycle - BusyBefore;
      busy.closes = cycle + longint'(l2_lat_max) + BusyAfter;
      if (walk_last_read.exists(producer) && cycle - walk_last_read[producer] <= NeedReadWindow)
        busy.opens = walk_last_read[producer] - BusyBefore;
      walk_last_read[producer] = cycle;
      walk_busy[producer].push_back(busy);
      while (walk_busy[producer].size() > 1 &&
             walk_busy[producer][0].closes < cycle - 2 * NeedReadWindow)
      void'(walk_busy[producer].pop_front());
      break;
    end
  end
endfunction

function automatic bit walk_behind(int producer, longint at);
  if (!walk_busy.exists(producer)) return 1'b0;
  foreach (walk_busy[producer][i])
  if (walk_busy[producer][i].opens <= at && at <= walk_busy[producer][i].closes) return 1'b1;
  return 1'b0;
endfunction

function automatic longint prefetch_key(longint line, int pf_id);
  return (line << 12) | longint'(pf_id & 12'hfff);
endfunction

function automatic bit need_consumer(int kind);
  return kind == NeedRunaheadConsumer || kind == NeedHopConsumer;
endfunction

// A consumer need is met by a prefetch to the L2 of its line with its own pf_id. The direct
// candidate of the same slot has the same pf_id but is a prefetch to the L1 (CTRL.L1_EN set),
// and it excuses the need only when it reached the filter first.
function automatic longint need_seen(int kind, longint line, int pf_id);
  longint key = prefetch_key(line, pf_id);
  if (need_consumer(kind)) return need_last_prefetch.exists(key) ? need_last_prefetch[key] : -1;
  return need_last_read.exists(line) ? need_last_read[line] : -1;
endfunction

// A need is met at once when a request of its kind went out within the lookback, because a
// chase may run ahead of its producer. A consumer need is also met when its line is in the
// filter window, where its prefetch would be dropped as a duplicate. A read need is also met
// when its line is in the value buffer or was put in the filter window by a value read, but
// never by a prefetch of the line, because a prefetch brings the chain tracker no value.
function automatic bit need_met_before(int kind, longint line, int pf_id);
  longint seen = need_seen(kind, line, pf_id);
  if (seen >= 0 && seen >= cycle - NeedLookback) return 1'b1;
  if (need_consumer(kind)) return line_in_filter(line);
  return line_in_buffer(line) || line_read_in_filter(line);
endfunction

function automatic void hop_cut_note(int producer, longint at);
  hop_cut[producer].push_back(at);
  while (hop_cut[producer].size() > 1 && hop_cut[producer][0] < at - 2 * NeedLookback)
  void'(hop_cut[producer].pop_front());
endfunction

function automatic bit hop_cut_within(int producer, longint from, longint to);
  if (!hop_cut.exists(producer)) return 1'b0;
  foreach (hop_cut[producer][i])
  if (hop_cut[producer][i] >= from && hop_cut[producer][i] <= to) return 1'b1;
  return 1'b0;
endfunction

function automatic bit line_in_filter(longint line);
  foreach (filter_history[i]) if (filter_history[i] == line) return 1'b1;
  return 1'b0;
endfunction

function automatic bit line_in_buffer(longint line);
  foreach (returned_lines[i]) if (returned_lines[i] == line) return 1'b1;
  return 1'b0;
endfunction

// the line is in the filter window and its last request, which put it there, was a value read
function automatic bit line_read_in_filter(longint line);
  longint key = line_key(LineRequested, line);
  if (!line_in_filter(line) || !line_history.exists(key) || !need_last_read.exists(line))
    return 1'b0;
  return line_history[key][$] == need_last_read[line];
endfunction

// a value read of the line would meet an earlier value read of it in the filter
function automatic bit read_filtered(longint line);
  return line_read_in_filter(line) && !line_in_buffer(line);
endfunction

// An op whose entry was never allocated, or whose read was lost, loses its read and every
// consumer prefetch under one counted ending. Once a consumer prefetch of the op has issued
// and its read is met, the entry had its word, so each other unmet need of the op stands for
// its own ending. With its read unmet, no value read brought the word, and a prefetch of the
// consumer's line came from another instance whose target shares the line. A
// run-ahead op that lost everything may instead be an instance its run skipped when K
// stepped up, which is settled per run at the end of the test.
function automatic void op_settle(longint op);
  if (op_unmet[op] == 0) return;
  if (verbose)
    $display(
        "OP %0d @%0d: unmet %0d, consumer issued %0d, run 0x%0h",
        op,
        cycle,
        op_unmet[op],
        op_consumer_issued[op],
        op_run[op]
    );
  if (op_consumer_issued[op] && !op_read_unmet.exists(op)) need_endings += op_unmet[op];
  else if (op_run[op] >= 0) begin
    if (!run_unmet.exists(op_run[op])) begin
      run_unmet[op_run[op]] = 0;
      run_prefetched[op_run[op]] = 0;
    end
    run_unmet[op_run[op]]++;
    if (op_prefetched.exists(op)) run_prefetched[op_run[op]]++;
  end else begin
    need_endings++;
    if (op_prefetched.exists(op)) need_endings_prefetched++;
  end
endfunction

// Excuses tied to the need's own chase, by its line, its source line and its link: for a
// consumer, a request of the line that met the filter first (after the word's answer, or
// after the op when the value buffer held the word's line) or a source read that met an
// earlier value read in the filter so that no word came, an error answer, the link disabled
// by the accuracy monitor, or a hop chase working behind its producer. A prefetch of a read
// need's line excuses nothing.
typedef enum int {
  NeedMet,
  NeedFiltered,
  NeedErrored,
  NeedDisabled,
  NeedBehind,
  NeedUnmet
} need_outcome_e;

function automatic need_outcome_e need_outcome(chase_need_t need);
  if (need_seen(need.kind, need.line, need.pf_id) >= need.start) return NeedMet;
  if (need.kind == NeedHopRead || need.kind == NeedHopConsumer) begin
    if (walk_behind(need.producer, need.start)) return NeedBehind;
    if (hop_cut_within(need.producer, need.start - NeedReadWindow, need.deadline))
      return NeedFiltered;
  end
  if (need_consumer(need.kind)) begin
    bit word_came = 1'b0;
    longint answers = line_key(LineAnswered, need.source_line);
    longint counts = line_key(LineAnswerIndex, need.source_line);
    if (mpf_acc_disabled_within(need.pf_id, need.start - NeedLookback, need.deadline) != 0)
      return NeedDisabled;
    if (need.source_filtered) return NeedFiltered;
    if (need.source_buffered && line_filtered_at(need.line, need.start, need.requests_then))
      return NeedFiltered;
    if (line_within(LineErrored, need.source_line, need.start - NeedLookback, need.deadline))
      return NeedErrored;
    if (line_history.exists(answers))
      foreach (line_history[answers][i]) begin
        longint at = line_history[answers][i];
        if (at < need.start - NeedLookback || at > need.deadline) continue;
        word_came = 1'b1;
        if (line_filtered_at(need.line, at, line_history[counts][i])) return NeedFiltered;
      end
    if (!word_came && line_within(LineRequested, need.line, need.start, need.deadline))
      return NeedFiltered;
  end else if (line_within(LineErrored, need.line, need.start, need.deadline)) begin
    return NeedErrored;
  end
  return NeedUnmet;
endfunction

function automatic void need_close(chase_need_t need);
  need_outcome_e outcome = need_outcome(need);
  bit unmet = outcome == NeedUnmet;
  if (op_open.exists(need.op)) begin
    op_open[need.op]--;
    if (outcome == NeedMet && need_consumer(need.kind)) op_consumer_issued[need.op] = 1'b1;
    if (unmet) op_unmet[need.op]++;
    if (unmet && !need_consumer(need.kind)) op_read_unmet[need.op] = 1'b1;
    if (unmet && !need_consumer(
            need.kind
        ) && (need.prefetched || line_within(
            LineRequested, need.line, need.start - NeedLookback, need.deadline
        )))
      op_prefetched[need.op] = 1'b1;
    if (op_open[need.op] == 0) begin
      op_settle(need.op);
      op_open.delete(need.op);
      op_unmet.delete(need.op);
      op_consumer_issued.delete(need.op);
      op_run.delete(need.op);
      op_prefetched.delete(need.op);
      op_read_unmet.delete(need.op);
    end
  end
  if (need.kind == NeedHopRead && (outcome == NeedFiltered || outcome == NeedErrored))
    hop_cut_note(need.producer, need.start);
  case (outcome)
    NeedMet: need_issued[need.kind]++;
    NeedFiltered: need_filtered[need.kind]++;
    NeedErrored: need_errored[need.kind]++;
    NeedDisabled: need_disabled[need.kind]++;
    NeedBehind:
    if (need.kind == NeedHopRead) need_behind++;
    else need_behind_consumer++;
    default: begin
      need_unmet[need.kind]++;
      if (verbose || need_unmet[need.kind] <= 5)
        $display(
            "NOTE @%0d %s: %s for va 0x%0h (pf_id 0x%03h, producer %0d) from cycle %0d not issued",
            cycle,
            test_name,
            need_name[need.kind],
            need.va,
            need.pf_id,
            need.producer,
            need.start
        );
    end
  endcase
endfunction

// Run-ahead ops of each run, for the step check: whether the read of the op's own instance
// was sent before the previous op retired, which only K of 2 or more allows, and whether the
// op retired while that read was still at the L2.
function automatic void runahead_note(longint run, longint unsigned va, longint stride,
                                      int k_limit);
  runahead_op_t entry;
  late_probe_t probe;
  longint line = physical_line(va - longint'(stride));
  if (line < 0) return;
  entry.at = cycle;
  entry.k_limit = k_limit;
  entry.late = 1'b0;
  entry.boundary = run_last_at.exists(run) && run_last_line[run] != line;
  entry.ahead = entry.boundary && need_last_read.exists(line) && need_last_read[line] <=
      run_last_at[run] + 2 && need_last_read[line] >= run_last_at[run] - NeedLookback;
  run_ops[run].push_back(entry);
  run_last_at[run] = cycle;
  run_last_line[run] = line;
  probe.run = run;
  probe.index = run_ops[run].size() - 1;
  probe.at = cycle;
  probe.line = line;
  late_probes.push_back(probe);
endfunction

function automatic void late_resolve(bit all);
  while (late_probes.size() > 0 && (all || late_probes[0].at + LateAfter < cycle)) begin
    late_probe_t probe = late_probes.pop_front();
    if (vread_open.exists(
            probe.line
        ) && vread_open[probe.line] >= probe.at - LateBefore &&
            vread_open[probe.line] <= probe.at + LateAfter)
      run_ops[probe.run][probe.index].late = 1'b1;
  end
endfunction

function automatic void need_collect();
  longint va;
  int kind, pf_id;
  while (mpf_model_chase_take(
      va, kind, pf_id
  ) != 0) begin
    chase_need_t need;
    longint line = physical_line(longint'(va));
    longint unsigned source = longint'(mpf_model_chase_info(2));
    need_total[kind]++;
    timing_note_chase(int'(mpf_model_chase_info(0)),
                      kind == NeedHopRead || kind == NeedHopConsumer);
    if (kind == NeedHopRead) begin
      hop_op_cycle.push_back(cycle);
      hop_op_next.push_back(longint'(va));
      if (hop_op_cycle.size() > EvidenceDepth) begin
        void'(hop_op_cycle.pop_front());
        void'(hop_op_next.pop_front());
      end
    end
    if (kind == NeedHopRead && line >= 0) begin
      walk_lines[pf_id].push_back(line);
      walk_cycles[pf_id].push_back(cycle);
      while (walk_cycles[pf_id][0] < cycle - NeedReadWindow) begin
        void'(walk_lines[pf_id].pop_front());
        void'(walk_cycles[pf_id].pop_front());
      end
    end
    if (kind == NeedRunaheadRead)
      runahead_note(mpf_model_chase_info(1), va, mpf_model_chase_info(3), int'(mpf_model_chase_info(
                    4)));
    if (verbose)
      $display(
          "NEED @%0d %s va 0x%0h line 0x%0h pf_id 0x%03h producer %0d",
          cycle,
          need_name[kind],
          va,
          line,
          pf_id,
          mpf_model_chase_info(
              0
          )
      );
    if (kind == NeedHopRead && line >= 0 && need_seen(
            kind, line, pf_id
        ) < cycle - NeedLookback && read_filtered(
            line
        ))
      hop_cut_note(pf_id, cycle);
    if (line < 0 || need_met_before(kind, line, pf_id)) begin
      need_before[kind]++;
      continue;
    end
    need.kind = kind;
    need.producer = int'(mpf_model_chase_info(0));
    need.pf_id = pf_id;
    need.line = line;
    need.source_line = physical_line(source);
    need.source_filtered = read_filtered(need.source_line);
    need.source_buffered = line_in_buffer(need.source_line);
    need.requests_then = requests_seen;
    need.prefetched = line_in_filter(line);
    need.va = va;
    need.op = mpf_model_chase_op();
    need.run = kind == NeedRunaheadRead || kind == NeedRunaheadConsumer ? mpf_model_chase_info(1) :
        -1;
    need.start = cycle;
    need.deadline = cycle + (need_consumer(kind) ? NeedConsumerWindow : NeedReadWindow);
    if (!op_open.exists(need.op)) begin
      op_open[need.op] = 0;
      op_unmet[need.op] = 0;
      op_consumer_issued[need.op] = 1'b0;
      op_run[need.op] = need.run;
    end
    op_open[need.op]++;
    if (need_consumer(kind)) need_open_consumer.push_back(need);
    else need_open_read.push_back(need);
  end
endfunction

// each queue holds one window, so its deadlines rise from the front
function automatic void need_expire(bit all);
  while (need_open_read.size() > 0 && (all || need_open_read[0].deadline <= cycle))
  need_close(need_open_read.pop_front());
  while (need_open_consumer.size() > 0 && (all || need_open_consumer[0].deadline <= cycle))
  need_close(need_open_consumer.pop_front());
  late_resolve(all);
endfunction

// Counted endings that can leave a need unmet and that no port shows for one chase: drops
// that depend on queue, table or channel state, a read that timed out, lost chase events and
// a hop chase overtaken by its producer. Filter drops, error answers and disabled links are
// tied to the needs of their own chase above instead.
function automatic longint need_excuses();
  int reasons[12] = '{
      `MPF_CNT_DROP_CHASE_FULL,
      `MPF_CNT_DROP_QUEUE_VREAD,
      `MPF_CNT_DROP_QUEUE_CHASE,
      `MPF_CNT_DROP_STALE,
      `MPF_CNT_DROP_MISSQ,
      `MPF_CNT_DROP_TIMEOUT,
      `MPF_CNT_DROP_TLB_STALE,
      `MPF_CNT_DROP_WITHDRAW,
      `MPF_CNT_DROP_ORT_FULL,
      `MPF_CNT_DROP_CHASE_EVT,
      `MPF_CNT_DROP_VBUF_FULL,
      `MPF_CNT_CHASE_OFFWALK
  };
  longint total = 0;
  foreach (reasons[i]) total += counter_value[reasons[i]];
  return total;
endfunction

function automatic longint need_unmet_total();
  longint total = 0;
  foreach (need_unmet[k]) total += need_unmet[k];
  return total;
endfunction

// Runs that stayed at K of 1 after a late read. From StepLatency cycles after the first late
// op of a run with a K limit of StepLimit or more, a run of at least StuckOps line-crossing ops none
// of which had its read sent before the previous op retired never stepped K up, so every
// late op in that stretch must have lost its chase event.
function automatic longint stuck_late_ops(output longint runs, output longint stuck);
  longint lost = 0;
  runs  = 0;
  stuck = 0;
  foreach (run_ops[run]) begin
    longint first_late = -1;
    int crossings = 0;
    int ahead = 0;
    int late = 0;
    bit limited = 1'b0;
    foreach (run_ops[run][i]) begin
      runahead_op_t entry = run_ops[run][i];
      if (first_late < 0 && entry.late && entry.k_limit >= StepLimit) first_late = entry.at;
      if (first_late < 0 || entry.at < first_late + StepLatency || !entry.boundary) continue;
      crossings++;
      if (entry.ahead) ahead++;
      if (entry.late) late++;
      if (entry.k_limit < StepLimit) limited = 1'b1;
    end
    if (first_late < 0) continue;
    runs++;
    if (crossings >= StuckOps && ahead == 0 && !limited) begin
      stuck++;
      lost += late;
      if (stuck <= 5)
        $display(
            "NOTE %s: run-ahead run 0x%0h late from cycle %0d, %0d line-crossing ops after it, none read ahead, %0d late",
            test_name,
            run,
            first_late,
            crossings,
            late
        );
    end
  end
  return lost;
endfunction

function automatic void need_check();
  longint excuses, skips_allowed, runs_late, runs_stuck, stuck_late;
  need_collect();
  need_expire(1'b1);
  excuses = need_excuses();

  // skipped instances of each run within its K steps, the rest as endings
  skips_allowed = 0;
  foreach (run_unmet[run]) begin
    longint allowance = mpf_model_run_allowance(run);
    longint used = run_unmet[run] < allowance ? run_unmet[run] : allowance;
    run_skips_used += used;
    skips_allowed += allowance;
    need_endings += run_unmet[run] - used;
    if (verbose)
      $display(
          "RUN 0x%0h: ops with nothing met %0d, skips allowed %0d, prefetched %0d",
          run,
          run_unmet[run],
          allowance,
          run_prefetched[run]
      );
    need_endings_prefetched += run_prefetched[run] < run_unmet[run] - used ? run_prefetched[run] :
        run_unmet[run] - used;
  end
  for (int k = 0; k < NeedKinds; k++)
  if (need_total[k] > 0)
    $display(
        "RESULT %s: %s needs %0d, met before %0d, issued %0d, filtered %0d, errored %0d, link disabled %0d, behind %0d, unmet %0d",
        test_name,
        need_name[k],
        need_total[k],
        need_before[k],
        need_issued[k],
        need_filtered[k],
        need_errored[k],
        need_disabled[k],
        k == NeedHopRead ? need_behind : (k == NeedHopConsumer ? need_behind_consumer : 0),
        need_unmet[k]
    );
  if (need_dropped_open > 0)
    $display(
        "RESULT %s: %0d open needs set aside at switches, flushes and resets",
        test_name,
        need_dropped_open
    );
  if (run_unmet.num() > 0)
    $display(
        "RESULT %s: run-ahead ops with nothing met %0d in %0d runs, %0d taken as skipped instances of K steps (allowed %0d)",
        test_name,
        run_skips_used + need_endings,
        run_unmet.num(),
        run_skips_used,
        skips_allowed
    );
  if (need_unmet_total() > 0)
    $display(
        "RESULT %s: %0d unmet needs call for %0d counted endings, %0d counted; %0d of the endings are of reads whose line a prefetch had put in the filter window",
        test_name,
        need_unmet_total(),
        need_endings,
        excuses,
        need_endings_prefetched
    );
  if (need_endings > excuses)
    fail($sformatf(
         "%0d chase needs call for %0d counted endings, only %0d counted",
         need_unmet_total(),
         need_endings,
         excuses
         ));

  // K steps up after a late read unless the chase event was lost
  stuck_late = stuck_late_ops(runs_late, runs_stuck);
  if (runs_late > 0)
    $display(
        "RESULT %s: run-ahead runs with a late read %0d, stuck at K of 1 %0d with %0d late ops, DROP_CHASE_EVT %0d",
        test_name,
        runs_late,
        runs_stuck,
        stuck_late,
        counter_value[`MPF_CNT_DROP_CHASE_EVT]
    );
  if (stuck_late > counter_value[`MPF_CNT_DROP_CHASE_EVT])
    fail($sformatf(
         "%0d run-ahead runs stayed at K of 1 after late reads, %0d late ops and %0d chase events lost",
         runs_stuck,
         stuck_late,
         counter_value[`MPF_CNT_DROP_CHASE_EVT]
         ));
endfunction
