`include "mpf_defs.vh"

module tb_req;

  localparam int Owners = `MPF_CHASE_ENTRIES;
  localparam int NumCnt = `MPF_NUM_CNT;
  localparam int CntW = `MPF_CNT_INC_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_por_n = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  logic s_ctx_switch = 1'b0;
  logic [`MPF_GEN_W-1:0] ctx_gen = '0;
  logic xlat_flush = 1'b0;
  logic [`MPF_TGEN_W-1:0] xlat_tgen = '0;

  logic s_xreq_valid = 1'b0;
  logic s_xreq_ready;
  logic [`MPF_REQ_TYPE_W-1:0] s_xreq_type = '0;
  logic [`MPF_PA_LINE_W-1:0] s_xreq_pa_line = '0;
  logic [`MPF_VA_LINE_W-1:0] s_xreq_va_line = '0;
  logic [2:0] s_xreq_word = '0;
  logic [`MPF_PF_ID_W-1:0] s_xreq_pf_id = '0;
  logic [`MPF_GEN_W-1:0] s_xreq_gen = '0;
  logic [`MPF_TGEN_W-1:0] s_xreq_tgen = '0;
  logic [`MPF_CHASE_IDX_W-1:0] s_xreq_owner = '0;
  logic [`MPF_CHASE_GEN_W-1:0] s_xreq_owner_gen = '0;

  logic s_lread_valid = 1'b0;
  logic s_lread_ready;
  logic [`MPF_VA_LINE_W-1:0] s_lread_line = '0;
  logic [2:0] s_lread_word = '0;
  logic [`MPF_CHASE_IDX_W-1:0] s_lread_owner = '0;
  logic [`MPF_CHASE_GEN_W-1:0] s_lread_owner_gen = '0;
  logic [`MPF_GEN_W-1:0] s_lread_gen = '0;

  logic m_word_valid;
  logic [`MPF_CHASE_IDX_W-1:0] m_word_owner;
  logic [`MPF_CHASE_GEN_W-1:0] m_word_owner_gen;
  logic [`MPF_WORD_W-1:0] m_word_data;
  logic m_rnote_valid;
  logic [`MPF_CHASE_IDX_W-1:0] m_rnote_owner;
  logic [`MPF_CHASE_GEN_W-1:0] m_rnote_owner_gen;
  logic [`MPF_NOTE_W-1:0] m_rnote_reason;

  logic m_l2_req_valid;
  logic m_l2_req_ready = 1'b0;
  logic [`MPF_REQ_TYPE_W-1:0] m_l2_req_type;
  logic [`MPF_PA_LINE_W-1:0] m_l2_req_line;
  logic [`MPF_L2_TAG_W-1:0] m_l2_req_tag;
  logic [`MPF_PF_ID_W-1:0] m_l2_req_pf_id;
  logic m_l2_rsp_valid = 1'b0;
  logic m_l2_rsp_ready;
  logic [`MPF_L2_TAG_W-1:0] m_l2_rsp_tag = '0;
  logic [`MPF_PA_LINE_W-1:0] m_l2_rsp_line = '0;
  logic [`MPF_LINE_W-1:0] m_l2_rsp_data = '0;
  logic m_l2_rsp_error = 1'b0;

  logic m_issue_valid;
  logic [`MPF_REQ_TYPE_W-1:0] m_issue_type;
  logic [`MPF_PF_ID_W-1:0] m_issue_pf_id;
  logic [NumCnt*CntW-1:0] m_cnt_inc;

  mpf_req dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rst_por_n        (rst_por_n),
      .s_ctx_switch     (s_ctx_switch),
      .ctx_gen          (ctx_gen),
      .xlat_flush       (xlat_flush),
      .xlat_tgen        (xlat_tgen),
      .s_xreq_valid     (s_xreq_valid),
      .s_xreq_ready     (s_xreq_ready),
      .s_xreq_type      (s_xreq_type),
      .s_xreq_pa_line   (s_xreq_pa_line),
      .s_xreq_va_line   (s_xreq_va_line),
      .s_xreq_word      (s_xreq_word),
      .s_xreq_pf_id     (s_xreq_pf_id),
      .s_xreq_gen       (s_xreq_gen),
      .s_xreq_tgen      (s_xreq_tgen),
      .s_xreq_owner     (s_xreq_owner),
      .s_xreq_owner_gen (s_xreq_owner_gen),
      .s_lread_valid    (s_lread_valid),
      .s_lread_ready    (s_lread_ready),
      .s_lread_line     (s_lread_line),
      .s_lread_word     (s_lread_word),
      .s_lread_owner    (s_lread_owner),
      .s_lread_owner_gen(s_lread_owner_gen),
      .s_lread_gen      (s_lread_gen),
      .m_word_valid     (m_word_valid),
      .m_word_owner     (m_word_owner),
      .m_word_owner_gen (m_word_owner_gen),
      .m_word_data      (m_word_data),
      .m_rnote_valid    (m_rnote_valid),
      .m_rnote_owner    (m_rnote_owner),
      .m_rnote_owner_gen(m_rnote_owner_gen),
      .m_rnote_reason   (m_rnote_reason),
      .m_l2_req_valid   (m_l2_req_valid),
      .m_l2_req_ready   (m_l2_req_ready),
      .m_l2_req_type    (m_l2_req_type),
      .m_l2_req_line    (m_l2_req_line),
      .m_l2_req_tag     (m_l2_req_tag),
      .m_l2_req_pf_id   (m_l2_req_pf_id),
      .m_l2_rsp_valid   (m_l2_rsp_valid),
      .m_l2_rsp_ready   (m_l2_rsp_ready),
      .m_l2_rsp_tag     (m_l2_rsp_tag),
      .m_l2_rsp_line    (m_l2_rsp_line),
      .m_l2_rsp_data    (m_l2_rsp_data),
      .m_l2_rsp_error   (m_l2_rsp_error),
      .m_issue_valid    (m_issue_valid),
      .m_issue_type     (m_issue_type),
      .m_issue_pf_id    (m_issue_pf_id),
      .m_cnt_inc        (m_cnt_inc)
  );

  `include "req_ref.svh"

  // run state
  int errors = 0;
  int case_errors = 0;
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  longint issued_lines = 0;
  ref_entry_t issued_window[$];

  // l2 model: random ready, answers after a random latency
  typedef struct {
    longint due;
    int unsigned tag;
    bit [`MPF_PA_LINE_W-1:0] line;
  } pending_t;
  pending_t pending[$];
  int ready_pct = 100;
  int lat_min = 2;
  int lat_max = 6;
  int error_pct = 0;
  int bogus_pct = 0;
  bit l2_auto = 1'b1;

  function automatic void fail(string text);
    errors++;
    case_errors++;
    if (errors <= 20) $display("ERROR @%0d %s", cycle, text);
  endfunction

  function automatic bit [`MPF_LINE_W-1:0] line_data(bit [`MPF_PA_LINE_W-1:0] line);
    bit [`MPF_LINE_W-1:0] data;
    for (int k = 0; k < 8; k++) data[k*64+:64] = {line[31:0] ^ 32'h5a5a_0000, 24'h0, 5'(k), 3'h3};
    return data;
  endfunction

  function automatic ref_in_t sample ();
    ref_in_t in;
    in.switch_event = s_ctx_switch;
    in.gen = ctx_gen;
    in.flush = xlat_flush;
    in.tgen = xlat_tgen;
    in.x_valid = s_xreq_valid;
    in.x_kind = s_xreq_type;
    in.x_pa = s_xreq_pa_line;
    in.x_va = s_xreq_va_line;
    in.x_word = s_xreq_word;
    in.x_pf_id = s_xreq_pf_id;
    in.x_gen = s_xreq_gen;
    in.x_tgen = s_xreq_tgen;
    in.x_owner = s_xreq_owner;
    in.x_owner_gen = s_xreq_owner_gen;
    in.l_valid = s_lread_valid;
    in.l_line = s_lread_line;
    in.l_word = s_lread_word;
    in.l_owner = s_lread_owner;
    in.l_owner_gen = s_lread_owner_gen;
    in.l_gen = s_lread_gen;
    in.req_ready = m_l2_req_ready;
    in.r_valid = m_l2_rsp_valid;
    in.r_tag = m_l2_rsp_tag;
    in.r_line = m_l2_rsp_line;
    in.r_data = m_l2_rsp_data;
    in.r_error = m_l2_rsp_error;
    return in;
  endfunction

  // every output against the reference, before the edge
  function automatic void compare(ref_in_t in);
    bit valid = ref_req_valid(in);
    if (s_xreq_ready !== ref_xreq_ready(in)) fail($sformatf("s_xreq_ready %b", s_xreq_ready));
    if (s_lread_ready !== ref_lread_ready(in)) fail($sformatf("s_lread_ready %b", s_lread_ready));
    if (m_l2_rsp_ready !== 1'b1) fail("m_l2_rsp_ready low");
    if (m_l2_req_valid !== valid) fail($sformatf("m_l2_req_valid %b", m_l2_req_valid));
    if (valid && {m_l2_req_type, m_l2_req_line, m_l2_req_tag, m_l2_req_pf_id} !==
        {ref_queue[0].kind[1:0], ref_queue[0].line, ref_queue[0].tag[3:0], ref_queue[0].pf_id})
      fail($sformatf(
           "m_l2_req type %0d line 0x%0h tag %0d, expected type %0d line 0x%0h tag %0d",
           m_l2_req_type,
           m_l2_req_line,
           m_l2_req_tag,
           ref_queue[0].kind,
           ref_queue[0].line,
           ref_queue[0].tag
           ));
    if (m_word_valid !== ref_word_valid) fail($sformatf("m_word_valid %b", m_word_valid));
    else if (ref_word_valid && {m_word_owner, m_word_owner_gen, m_word_data} !==
             {5'(ref_word_owner), ref_word_gen, ref_word_data})
      fail($sformatf(
           "word owner %0d data 0x%0h, expected owner %0d data 0x%0h",
           m_word_owner,
           m_word_data,
           ref_word_owner,
           ref_word_data
           ));
    if (m_rnote_valid !== ref_note_valid) fail($sformatf("m_rnote_valid %b", m_rnote_valid));
    else if (ref_note_valid && {m_rnote_owner, m_rnote_owner_gen, m_rnote_reason} !==
             {5'(ref_note_owner), ref_note_gen, 3'(ref_note_reason)})
      fail($sformatf(
           "notice owner %0d reason %0d, expected owner %0d reason %0d",
           m_rnote_owner,
           m_rnote_reason,
           ref_note_owner,
           ref_note_reason
           ));
    if (m_issue_valid !== ref_issue_valid) fail($sformatf("m_issue_valid %b", m_issue_valid));
    else if (ref_issue_valid && {m_issue_type, m_issue_pf_id} !==
             {ref_issue_kind[1:0], ref_issue_pf_id})
      fail("issue event payload");
    for (int i = 0; i < NumCnt; i++)
    if (m_cnt_inc[i*CntW+:CntW] !== CntW'(ref_cnt[i]))
      fail($sformatf(
           "counter %0d increments %0d, expected %0d", i, m_cnt_inc[i*CntW+:CntW], ref_cnt[i]));
  endfunction

  // l2 model, driven one step after each edge; an answer not taken in reset is held
  bit rsp_held = 1'b0;

  always @(posedge clk) begin
    #1;
    if (l2_auto) m_l2_req_ready = $urandom_range(99) < ready_pct;
    if (l2_auto && !rsp_held) begin
      m_l2_rsp_valid = 1'b0;
      if (pending.size() > 0 && pending[0].due <= cycle) begin
        m_l2_rsp_valid = 1'b1;
        m_l2_rsp_tag   = pending[0].tag[3:0];
        m_l2_rsp_line  = pending[0].line;
        m_l2_rsp_data  = line_data(pending[0].line);
        m_l2_rsp_error = $urandom_range(99) < error_pct;
        void'(pending.pop_front());
      end else if ($urandom_range(99) < bogus_pct) begin
        m_l2_rsp_valid = 1'b1;
        m_l2_rsp_tag   = 4'($urandom());
        m_l2_rsp_line  = {18'h0, 32'($urandom())};
        m_l2_rsp_data  = line_data(m_l2_rsp_line);
        m_l2_rsp_error = 1'b0;
      end
    end
  end

  // compare and step the reference in the middle of every cycle
  bit xreq_taken;
  bit lread_taken;

  always @(negedge clk) begin
    ref_in_t in;
    in = sample ();
    xreq_taken = rst_n && s_xreq_valid && s_xreq_ready;
    rsp_held = m_l2_rsp_valid && m_l2_rsp_ready !== 1'b1;
    lread_taken = rst_n && s_lread_valid && s_lread_ready;
    if (!rst_n) begin
      if (m_l2_req_valid !== 1'b0 || m_l2_rsp_ready !== 1'b0 || m_word_valid !== 1'b0 ||
          m_rnote_valid !== 1'b0 || m_issue_valid !== 1'b0 || s_xreq_ready !== 1'b0 ||
          s_lread_ready !== 1'b0)
        fail("valid or ready output high in reset");
    end else begin
      compare(in);
      if (m_l2_req_valid && m_l2_req_ready) begin
        // Independent window check on what leaves the unit: a line is prefetched at
        // most once, and value-read at most once, within 64 requests.
        bit read;
        read = m_l2_req_type == `MPF_REQ_VREAD;
        foreach (issued_window[i])
        if (issued_window[i].line == m_l2_req_line && (issued_window[i].read || !read))
          fail($sformatf("line 0x%0h issued again within 64 requests", m_l2_req_line));
        issued_window.push_back('{m_l2_req_line, read});
        if (issued_window.size() > `MPF_FILTER_ENTRIES) void'(issued_window.pop_front());
        issued_lines++;
        if (m_l2_req_type == `MPF_REQ_VREAD && l2_auto)
          pending.push_back('{cycle + $urandom_range(lat_max, lat_min), m_l2_req_tag, m_l2_req_line
                            });
      end
      // withdrawn requests hold filter entries without issuing, so the issue
      // history restarts at every withdrawal
      if (s_ctx_switch || xlat_flush) issued_window.delete();
      ref_step(in);
    end
  end

  // The generation advances at the end of the switch cycle, as mpf_dep does it.
  task automatic tick();
    @(posedge clk);
    cycle++;
    #1;
    if (xreq_taken) s_xreq_valid = 1'b0;
    if (lread_taken) s_lread_valid = 1'b0;
    if (s_ctx_switch && rst_n) ctx_gen = ctx_gen + 1'b1;
    s_ctx_switch = 1'b0;
    xlat_flush   = 1'b0;
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  // a power-on reset, or a reset of the block alone with the L2 still running
  task automatic reset_unit(bit power_on = 1'b1);
    rst_n = 1'b0;
    if (power_on) rst_por_n = 1'b0;
    s_xreq_valid   = 1'b0;
    s_lread_valid  = 1'b0;
    m_l2_rsp_valid = 1'b0;
    pending.delete();
    issued_window.delete();
    repeat (3) @(posedge clk);
    #1;
    cycle += 3;
    rst_n = 1'b1;
    rst_por_n = 1'b1;
    ref_reset(power_on);
    foreach (ref_total[i]) ref_total[i] = 0;
  endtask

  // a request on s_xreq from the next edge on, of the current generations
  task automatic present(int unsigned kind, bit [`MPF_PA_LINE_W-1:0] pa, int unsigned owner = 0,
                         int unsigned word = 0, bit [`MPF_PF_ID_W-1:0] pf_id = '0);
    s_xreq_valid = 1'b1;
    s_xreq_type = 2'(kind);
    s_xreq_pa_line = pa;
    s_xreq_va_line = {8'h0, pa};
    s_xreq_word = 3'(word);
    s_xreq_pf_id = pf_id;
    s_xreq_gen = ctx_gen;
    s_xreq_tgen = xlat_tgen;
    s_xreq_owner = 5'(owner);
    s_xreq_owner_gen = 3'(owner + 1);
  endtask

  // a reset of the block alone, with the L2 model still answering
  task automatic block_reset();
    rst_n = 1'b0;
    s_xreq_valid = 1'b0;
    s_lread_valid = 1'b0;
    issued_window.delete();
    repeat (3) begin
      @(posedge clk);
      cycle++;
    end
    #1;
    rst_n = 1'b1;
    ref_reset(1'b0);
  endtask

  task automatic send(int unsigned kind, bit [`MPF_PA_LINE_W-1:0] pa, int unsigned owner = 0,
                      int unsigned word = 0, bit [`MPF_PF_ID_W-1:0] pf_id = '0);
    present(kind, pa, owner, word, pf_id);
    do tick(); while (!xreq_taken);
  endtask

  task automatic local_read(bit [`MPF_VA_LINE_W-1:0] line, int unsigned owner, int unsigned word);
    s_lread_valid = 1'b1;
    s_lread_line = line;
    s_lread_word = 3'(word);
    s_lread_owner = 5'(owner);
    s_lread_owner_gen = 3'(owner + 2);
    s_lread_gen = ctx_gen;
    do tick(); while (!lread_taken);
  endtask

  task automatic answer(int unsigned tag, bit [`MPF_PA_LINE_W-1:0] line, bit error = 1'b0);
    m_l2_rsp_valid = 1'b1;
    m_l2_rsp_tag   = 4'(tag);
    m_l2_rsp_line  = line;
    m_l2_rsp_data  = line_data(line);
    m_l2_rsp_error = error;
    tick();
    m_l2_rsp_valid = 1'b0;
  endtask

  // take every request the unit holds, answering none
  task automatic drain(int count);
    m_l2_req_ready = 1'b1;
    ticks(count);
  endtask

  task automatic begin_case(string name);
    reset_unit();
    case_errors = 0;
    l2_auto = 1'b1;
    ready_pct = 100;
    lat_min = 2;
    lat_max = 6;
    error_pct = 0;
    bogus_pct = 0;
    $display("case %s", name);
  endtask

  task automatic end_case(string name);
    ticks(80);
    if (case_errors == 0) passed++;
    else begin
      failed++;
      $display("FAIL %s (%0d mismatches)", name, case_errors);
    end
  endtask

  function automatic void expect_total(string what, int index, longint low, longint high);
    if (ref_total[index] < low || ref_total[index] > high)
      fail($sformatf("%s: %0d, expected %0d to %0d", what, ref_total[index], low, high));
  endfunction

  `include "req_cases.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    run_cases();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
