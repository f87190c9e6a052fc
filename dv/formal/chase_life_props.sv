`include "mpf_defs.vh"

module chase_life_props #(
    parameter integer BUSY_CHECK = 1,
    parameter [3:0] FREE = 4'd0,
    parameter [3:0] SENDING = 4'd2,
    parameter [3:0] BUSY = 4'd7
) (
    input wire clk,
    input wire rst_n,
    input wire ctx_switch,

    input wire [                   3:0] state    [0:`MPF_CHASE_ENTRIES-1],
    input wire [`MPF_CHASE_ENTRIES-1:0] ending,
    input wire [ `MPF_CHASE_LIFE_W-1:0] age      [0:`MPF_CHASE_ENTRIES-1],
    input wire [ `MPF_CHASE_LIFE_W-1:0] age_clock,

    input wire                        send_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] send_entry,
    input wire                        engine_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] engine_entry,
    input wire                        value_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] value_entry,
    input wire                        sum_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] sum_entry
);

  wire clock_ok;
  wire age_step_ok;
  wire age_start_ok;
  wire last_tick_ok;
  wire ending_ok;
  wire sending_ok;
  wire busy_ok;
  wire send_held;
  wire stages_busy;
  wire stages_apart;
  wire busy_staged;

  chase_life_shadow #(
      .FREE   (FREE),
      .SENDING(SENDING),
      .BUSY   (BUSY)
  ) shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_switch  (ctx_switch),
      .state       (state),
      .ending      (ending),
      .age         (age),
      .age_clock   (age_clock),
      .clock_ok    (clock_ok),
      .age_step_ok (age_step_ok),
      .age_start_ok(age_start_ok),
      .last_tick_ok(last_tick_ok),
      .ending_ok   (ending_ok),
      .sending_ok  (sending_ok),
      .busy_ok     (busy_ok),
      .send_valid  (send_valid),
      .send_entry  (send_entry),
      .engine_valid(engine_valid),
      .engine_entry(engine_entry),
      .value_valid (value_valid),
      .value_entry (value_entry),
      .sum_valid   (sum_valid),
      .sum_entry   (sum_entry),
      .send_held   (send_held),
      .stages_busy (stages_busy),
      .stages_apart(stages_apart),
      .busy_staged (busy_staged)
  );

  // lifetime steps
  a_clock :
  assert property (@(posedge clk) disable iff (!rst_n) clock_ok);
  a_age_step :
  assert property (@(posedge clk) disable iff (!rst_n) age_step_ok);
  a_age_start :
  assert property (@(posedge clk) disable iff (!rst_n) age_start_ok);
  a_last_tick :
  assert property (@(posedge clk) disable iff (!rst_n) last_tick_ok);
  a_ending :
  assert property (@(posedge clk) disable iff (!rst_n) ending_ok);
  a_sending :
  assert property (@(posedge clk) disable iff (!rst_n) sending_ok);

  a_send_held :
  assert property (@(posedge clk) disable iff (!rst_n) send_held);
  a_stages_busy :
  assert property (@(posedge clk) disable iff (!rst_n) stages_busy);
  a_stages_apart :
  assert property (@(posedge clk) disable iff (!rst_n) stages_apart);
  a_busy_staged :
  assert property (@(posedge clk) disable iff (!rst_n) busy_staged);

  // the lifetime proof leaves the busy bound to the random run
  if (BUSY_CHECK != 0) begin : g_busy
    a_busy :
    assert property (@(posedge clk) disable iff (!rst_n) busy_ok);
  end

endmodule

`ifndef MPF_LIFE_BUSY_CHECK
`define MPF_LIFE_BUSY_CHECK 1
`endif

bind mpf_chase chase_life_props #(
    .BUSY_CHECK(`MPF_LIFE_BUSY_CHECK),
    .FREE   (ST_FREE),
    .SENDING(ST_SENDING),
    .BUSY   (ST_BUSY)
) u_chase_life_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctx_switch  (ctx_switch),
    .state       (state_reg),
    .ending      (ending_reg),
    .age         (age_reg),
    .age_clock   (age_clock_reg),
    .send_valid  (send_valid_reg),
    .send_entry  (send_entry_reg),
    .engine_valid(engine_valid_reg),
    .engine_entry(engine_entry_reg),
    .value_valid (u_engine.value_valid_reg),
    .value_entry (u_engine.value_entry_reg),
    .sum_valid   (u_engine.sum_valid_reg),
    .sum_entry   (u_engine.sum_entry_reg)
);
