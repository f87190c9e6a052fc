`include "mpf_defs.vh"

module props_tb;

  localparam integer CYCLES = 40000;
  localparam integer LQ_DEPTH = `MPF_LINK_QUEUE_DEPTH;
  localparam integer LQ_PTR_W = $clog2(LQ_DEPTH);
  localparam integer LQ_DATA_W = 16;
  localparam integer LQ_VERDICT_W = 8;
  localparam integer XQ_WIDTH = 8;
  localparam integer LINES = 96;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg clear = 1'b0;
  integer cycle;
  integer seed;

  always #5 clk = ~clk;

  // link op queue
  reg  [               1:0] lq_push_valid = 2'b00;
  reg  [   2*LQ_DATA_W-1:0] lq_push_data = '0;
  wire [               1:0] lq_push_accept;
  wire [    2*LQ_PTR_W-1:0] lq_push_slot;
  reg  [               1:0] lq_verdict_write = 2'b00;
  reg  [    2*LQ_PTR_W-1:0] lq_verdict_slot = '0;
  reg  [2*LQ_VERDICT_W-1:0] lq_verdict_data = '0;
  reg                       lq_pop = 1'b0;
  wire                      lq_head_valid;
  wire [      LQ_PTR_W-1:0] lq_head_slot;
  wire [     LQ_DATA_W-1:0] lq_head_data;
  wire [  LQ_VERDICT_W-1:0] lq_head_verdict;

  mpf_link_queue #(
      .DEPTH    (LQ_DEPTH),
      .PTR_W    (LQ_PTR_W),
      .DATA_W   (LQ_DATA_W),
      .VERDICT_W(LQ_VERDICT_W)
  ) u_link_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .push_valid   (lq_push_valid),
      .push_data    (lq_push_data),
      .push_accept  (lq_push_accept),
      .push_slot    (lq_push_slot),
      .verdict_write(lq_verdict_write),
      .verdict_slot (lq_verdict_slot),
      .verdict_data (lq_verdict_data),
      .pop          (lq_pop),
      .head_valid   (lq_head_valid),
      .head_slot    (lq_head_slot),
      .head_data    (lq_head_data),
      .head_verdict (lq_head_verdict)
  );

  // direct candidate queue and notice queue shapes
  reg  [           1:0] dq_valid = 2'b00;
  reg  [2*XQ_WIDTH-1:0] dq_data = '0;
  wire [           1:0] dq_drop;
  wire                  dq_m_valid;
  reg                   dq_m_ready = 1'b0;
  wire [  XQ_WIDTH-1:0] dq_m_data;
  wire [           2:0] dq_count;

  mpf_xlat_queue #(
      .DEPTH  (`MPF_CAND_QUEUE_DEPTH),
      .WIDTH  (XQ_WIDTH),
      .LANES  (2),
      .BYPASS (1),
      .COUNT_W(3)
  ) u_direct_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(dq_valid),
      .s_data (dq_data),
      .s_drop (dq_drop),
      .m_valid(dq_m_valid),
      .m_ready(dq_m_ready),
      .m_data (dq_m_data),
      .count  (dq_count)
  );

  reg  [           3:0] nq_valid = 4'b0000;
  reg  [4*XQ_WIDTH-1:0] nq_data = '0;
  wire [           3:0] nq_drop;
  wire                  nq_m_valid;
  reg                   nq_m_ready = 1'b0;
  wire [  XQ_WIDTH-1:0] nq_m_data;
  wire [           3:0] nq_count;

  mpf_xlat_queue #(
      .DEPTH  (10),
      .WIDTH  (XQ_WIDTH),
      .LANES  (4),
      .BYPASS (0),
      .COUNT_W(4)
  ) u_notice_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(nq_valid),
      .s_data (nq_data),
      .s_drop (nq_drop),
      .m_valid(nq_m_valid),
      .m_ready(nq_m_ready),
      .m_data (nq_m_data),
      .count  (nq_count)
  );

  // recent-line filter
  reg  [`MPF_PA_LINE_W-1:0] line_pool           [0:LINES-1];
  reg  [`MPF_PA_LINE_W-1:0] lookup_line = '0;
  wire                      lookup_hit;
  reg                       insert_valid = 1'b0;
  reg  [`MPF_PA_LINE_W-1:0] insert_line = '0;

  mpf_req_filter u_filter (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_line (lookup_line),
      .lookup_hit  (lookup_hit),
      .insert_valid(insert_valid),
      .insert_line (insert_line)
  );

  // slots held by the link queue, for verdict writes
  int live_slots[$];
  int lq_full_drops = 0;
  int lq_double_pushes = 0;
  int lq_verdicts = 0;
  int dq_drops = 0;
  int dq_bypass_pops = 0;
  int nq_drops = 0;
  int filter_hits = 0;
  int filter_misses = 0;
  int push_rate = 50;
  int pop_rate = 50;
  int ready_rate = 50;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      live_slots.delete();
    end else begin
      if (lq_pop && lq_head_valid) void'(live_slots.pop_front());
      if (lq_push_accept[0]) live_slots.push_back(int'(lq_push_slot[0+:LQ_PTR_W]));
      if (lq_push_accept[1]) live_slots.push_back(int'(lq_push_slot[LQ_PTR_W+:LQ_PTR_W]));
    end
    if (rst_n) begin
      if (lq_push_valid[1] && !lq_push_accept[1]) lq_full_drops++;
      if (&lq_push_accept) lq_double_pushes++;
      if (|lq_verdict_write) lq_verdicts++;
      if (|dq_drop) dq_drops++;
      if (dq_m_valid && dq_m_ready && dq_count == 0) dq_bypass_pops++;
      if (|nq_drop) nq_drops++;
      if (lookup_hit) filter_hits++;
      else filter_misses++;
    end
  end

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic drive();
    int first;
    int second;

    // rates change in phases so the queues fill and drain
    if (cycle % 500 == 0) begin
      push_rate  = $urandom % 100;
      pop_rate   = $urandom % 100;
      ready_rate = $urandom % 100;
    end
    rst_n <= !((cycle < 4) || ((cycle % 9973) < 3));
    clear <= chance(1) && chance(20);

    lq_push_valid <= {chance(push_rate), chance(push_rate)};
    lq_push_data <= {16'($urandom), 16'($urandom)};
    lq_pop <= chance(pop_rate);
    lq_verdict_write <= 2'b00;
    if (live_slots.size() > 0 && chance(40)) begin
      first  = live_slots[$urandom%live_slots.size()];
      second = live_slots[$urandom%live_slots.size()];
      lq_verdict_write <= {first != second && chance(50), 1'b1};
      lq_verdict_slot  <= {LQ_PTR_W'(second), LQ_PTR_W'(first)};
      lq_verdict_data  <= 16'($urandom);
    end

    dq_valid <= {chance(push_rate), chance(push_rate)};
    dq_data <= 16'($urandom);
    dq_m_ready <= chance(ready_rate);
    nq_valid <= {
      chance(push_rate / 2), chance(push_rate / 2), chance(push_rate / 2), chance(push_rate / 2)
    };
    nq_data <= $urandom;
    nq_m_ready <= chance(ready_rate);

    insert_valid <= chance(60);
    insert_line <= line_pool[$urandom%LINES];
    lookup_line <= line_pool[$urandom%LINES];
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 11;
    void'($urandom(seed));
    for (int i = 0; i < LINES; i++) begin
      line_pool[i] = {$urandom, $urandom};
    end
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    $display("activity: link full drops %0d, double pushes %0d, verdicts %0d", lq_full_drops,
             lq_double_pushes, lq_verdicts);
    $display("activity: direct drops %0d, bypass pops %0d, notice drops %0d", dq_drops,
             dq_bypass_pops, nq_drops);
    $display("activity: filter hits %0d, misses %0d", filter_hits, filter_misses);
    if (lq_full_drops == 0 || lq_double_pushes == 0 || lq_verdicts == 0 || dq_drops == 0 ||
        dq_bypass_pops == 0 || nq_drops == 0 || filter_hits == 0 || filter_misses == 0) begin
      $display("FAIL props: stimulus missed a case");
    end else begin
      $display("PASS props");
    end
    $finish;
  end

endmodule
