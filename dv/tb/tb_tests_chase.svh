// chase tests and memory-timing replay

function automatic real percent(longint part, longint whole);
  return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
endfunction

function automatic void timing_measure(string name);
  longint prefetches = issued[`MPF_REQ_PF_L2] + issued[`MPF_REQ_PF_L1];
  longint useful = fb_l1_sent + fb_l2_sent;
  longint requests = prefetches + issued[`MPF_REQ_VREAD];
  $display(
      "MEASURE timing %s: loads %0d, cycles %0d, L1 misses %0d, covered %0d = %0.1f%% (%0d by value reads), prefetches %0d, useful %0d = %0.1f%%, value reads %0d, requests per 1,000 loads %0.1f",
      name, user_loads_driven, tm_last_retire - tm_first_retire, tm_misses, tm_covered, percent(
      tm_covered, tm_misses), tm_covered_vread, prefetches, useful, percent(useful, prefetches),
      issued[`MPF_REQ_VREAD],
      user_loads_driven == 0 ? 0.0 : 1000.0 * real'(requests) / real'(user_loads_driven));
endfunction

task automatic test_timing(string name);
  string path;
  int lines;
  start();
  timing_reset();
  timing_mode = 1'b1;
  if (!$value$plusargs("TRACE=%s", path)) path = {"build/traces/", name, ".trace"};
  lines = load_trace(path);
  if (lines <= 0) begin
    fail($sformatf("trace %s is missing or empty", path));
    return;
  end
  map_trace_pages(1);
  watchdog_limit = 20000;
  check_end(1'b0);
  timing_measure(name);
endtask

string chase_test_names[$] = '{"list_switch", "stride_change"};

function automatic int chase_test_number(string name);
  foreach (chase_test_names[i]) if (chase_test_names[i] == name) return 200 + i;
  return -1;
endfunction

initial begin
  wait (selected == 102);
  test_timing(test_name.substr(7, test_name.len() - 1));
  finish_test();
end
