// chase needs: every hop read and every run-ahead read and consumer prefetch the model computes

localparam int NeedHopRead = 0;
localparam int NeedRunaheadRead = 1;
localparam int NeedRunaheadConsumer = 2;
localparam int NeedReadWindow = 2 * `MPF_CHASE_TIMEOUT;
localparam int NeedConsumerWindow = 3 * `MPF_CHASE_TIMEOUT;
localparam int NeedLookback = 4096;
localparam int ValueBufferLines = 4;
localparam int BusyBefore = 64;
localparam int BusyAfter = 24;

import "DPI-C" function longint mpf_model_chase_op();

typedef struct {
  int kind;
  int producer;
  longint line;
  longint unsigned va;
  longint op;
  longint start;
  longint deadline;
} chase_need_t;

chase_need_t need_open_read[$];
chase_need_t need_open_consumer[$];
longint need_total[3];
longint need_before[3];
longint need_issued[3];
longint need_unmet[3];
longint need_behind = 0;
longint need_dropped_open = 0;
longint need_last_read[longint];
longint need_last_pf_l2[longint];
longint returned_lines[$];
string need_name[3] = '{"hop read", "run-ahead read", "run-ahead consumer"};

// open needs, unmet needs and issued consumer prefetches of each run-ahead op, and the
// counted endings that the unmet needs call for
int op_open[longint];
int op_unmet[longint];
bit op_consumer_issued[longint];
longint need_endings = 0;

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

function automatic void need_reset();
  need_open_read.delete();
  need_open_consumer.delete();
  need_last_read.delete();
  need_last_pf_l2.delete();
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
  need_dropped_open = 0;
  need_behind = 0;
  op_open.delete();
  op_unmet.delete();
  op_consumer_issued.delete();
  need_endings = 0;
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

function automatic void need_returned(longint line);
  answer_cycle.push_back(cycle);
  answer_line.push_back(line);
  if (answer_cycle.size() > EvidenceDepth) begin
    void'(answer_cycle.pop_front());
    void'(answer_line.pop_front());
  end
  returned_lines.push_back(line);
  while (returned_lines.size() > ValueBufferLines) void'(returned_lines.pop_front());
endfunction

function automatic void need_request(bit [1:0] req_type, bit [49:0] line);
  if (req_type == `MPF_REQ_VREAD) begin
    need_last_read[longint'(line)] = cycle;
    vread_log_line.push_back(longint'(line));
    vread_log_insns.push_back(insns_driven);
    vread_cycle.push_back(cycle);
    vread_line.push_back(longint'(line));
    if (vread_cycle.size() > EvidenceDepth) begin
      void'(vread_cycle.pop_front());
      void'(vread_line.pop_front());
    end
    walk_note_read(longint'(line));
  end else if (req_type == `MPF_REQ_PF_L2) need_last_pf_l2[longint'(line)] = cycle;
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

function automatic longint need_seen(int kind, longint line);
  if (kind == NeedRunaheadConsumer)
    return need_last_pf_l2.exists(line) ? need_last_pf_l2[line] : -1;
  return need_last_read.exists(line) ? need_last_read[line] : -1;
endfunction

// A need is met at once when its line is in the filter window or the value buffer, because
// a request for it would then be dropped or served without a transfer, or when a request of
// its kind went out within the lookback, because a chase may run ahead of its producer.
function automatic bit need_met_before(int kind, longint line);
  longint seen = need_seen(kind, line);
  if (seen >= 0 && seen >= cycle - NeedLookback) return 1'b1;
  foreach (filter_history[i]) if (filter_history[i] == line) return 1'b1;
  foreach (returned_lines[i]) if (returned_lines[i] == line) return 1'b1;
  return 1'b0;
endfunction

// A run-ahead entry that is never allocated, or whose read is lost, loses its read and every
// consumer prefetch under one counted ending. Once a consumer prefetch of the op has issued,
// the entry had its word, so each other unmet need of the op stands for its own ending.
function automatic void op_settle(longint op);
  if (op_unmet[op] == 0) return;
  need_endings += op_consumer_issued[op] ? op_unmet[op] : 1;
endfunction

function automatic void need_close(chase_need_t need);
  bit issued = need_seen(need.kind, need.line) >= need.start;
  bit runahead = need.kind != NeedHopRead;
  if (runahead) begin
    op_open[need.op]--;
    if (issued && need.kind == NeedRunaheadConsumer) op_consumer_issued[need.op] = 1'b1;
    if (!issued) op_unmet[need.op]++;
    if (op_open[need.op] == 0) begin
      op_settle(need.op);
      op_open.delete(need.op);
      op_unmet.delete(need.op);
      op_consumer_issued.delete(need.op);
    end
  end
  if (issued) begin
    need_issued[need.kind]++;
  end else if (need.kind == NeedHopRead && walk_behind(need.producer, need.start)) begin
    need_behind++;
  end else begin
    need_unmet[need.kind]++;
    if (!runahead) need_endings++;
    if (verbose || need_unmet[need.kind] <= 5)
      $display(
          "NOTE @%0d %s: %s for va 0x%0h from cycle %0d not issued",
          cycle,
          test_name,
          need_name[need.kind],
          need.va,
          need.start
      );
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
    need_total[kind]++;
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
    if (verbose)
      $display(
          "NEED @%0d %s va 0x%0h line 0x%0h producer %0d", cycle, need_name[kind], va, line, pf_id
      );
    if (line < 0 || need_met_before(kind, line)) begin
      need_before[kind]++;
      continue;
    end
    need.kind = kind;
    need.producer = kind == NeedHopRead ? pf_id : -1;
    need.line = line;
    need.va = va;
    need.op = mpf_model_chase_op();
    need.start = cycle;
    need.deadline = cycle + (kind == NeedRunaheadConsumer ? NeedConsumerWindow : NeedReadWindow);
    if (kind != NeedHopRead) begin
      if (!op_open.exists(need.op)) begin
        op_open[need.op] = 0;
        op_unmet[need.op] = 0;
        op_consumer_issued[need.op] = 1'b0;
      end
      op_open[need.op]++;
    end
    if (kind == NeedRunaheadConsumer) need_open_consumer.push_back(need);
    else need_open_read.push_back(need);
  end
endfunction

// each queue holds one window, so its deadlines rise from the front
function automatic void need_expire(bit all);
  while (need_open_read.size() > 0 && (all || need_open_read[0].deadline <= cycle))
  need_close(need_open_read.pop_front());
  while (need_open_consumer.size() > 0 && (all || need_open_consumer[0].deadline <= cycle))
  need_close(need_open_consumer.pop_front());
endfunction

// Counted endings that can leave a need unmet: drops that depend on queue, table or channel
// state, a read that timed out or was answered with an error, and a hop chase overtaken by
// its producer.
function automatic longint need_excuses();
  int reasons[15] = '{
      `MPF_CNT_DROP_CHASE_FULL,
      `MPF_CNT_DROP_QUEUE_VREAD,
      `MPF_CNT_DROP_QUEUE_CHASE,
      `MPF_CNT_DROP_STALE,
      `MPF_CNT_DROP_DISABLED,
      `MPF_CNT_DROP_MISSQ,
      `MPF_CNT_DROP_FILTER,
      `MPF_CNT_DROP_L2_ERR,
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
  return need_unmet[0] + need_unmet[1] + need_unmet[2];
endfunction

function automatic void need_check();
  longint excuses;
  need_collect();
  need_expire(1'b1);
  excuses = need_excuses();
  for (int k = 0; k < 3; k++)
  if (need_total[k] > 0)
    $display(
        "RESULT %s: %s needs %0d, met before %0d, issued %0d, behind %0d, unmet %0d",
        test_name,
        need_name[k],
        need_total[k],
        need_before[k],
        need_issued[k],
        k == NeedHopRead ? need_behind : 0,
        need_unmet[k]
    );
  if (need_dropped_open > 0)
    $display(
        "RESULT %s: %0d open needs set aside at switches, flushes and resets",
        test_name,
        need_dropped_open
    );
  if (need_unmet_total() > 0)
    $display(
        "RESULT %s: %0d unmet needs call for %0d counted endings, %0d counted",
        test_name,
        need_unmet_total(),
        need_endings,
        excuses
    );
  if (need_endings > excuses)
    fail($sformatf(
         "%0d chase needs call for %0d counted endings, only %0d counted",
         need_unmet_total(),
         need_endings,
         excuses
         ));
endfunction
