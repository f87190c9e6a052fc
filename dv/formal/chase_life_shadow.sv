`include "mpf_defs.vh"

module chase_life_shadow #(
    parameter integer ENTRIES = `MPF_CHASE_ENTRIES,
    parameter integer BUSY_MAX = 32,
    parameter [3:0] FREE = 4'd0,
    parameter [3:0] SENDING = 4'd2,
    parameter [3:0] BUSY = 4'd7
) (
    input wire clk,
    input wire rst_n,
    input wire ctx_switch,

    input wire [                  3:0] state    [0:ENTRIES-1],
    input wire [          ENTRIES-1:0] ending,
    input wire [`MPF_CHASE_LIFE_W-1:0] age      [0:ENTRIES-1],
    input wire [`MPF_CHASE_LIFE_W-1:0] age_clock,

    input wire                        send_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] send_entry,
    input wire                        engine_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] engine_entry,
    input wire                        value_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] value_entry,
    input wire                        sum_valid,
    input wire [`MPF_CHASE_IDX_W-1:0] sum_entry,

    output wire clock_ok,
    output reg  age_step_ok,
    output reg  age_start_ok,
    output reg  last_tick_ok,
    output reg  ending_ok,
    output reg  sending_ok,
    output reg  busy_ok,
    output wire send_held,
    output wire stages_busy,
    output wire stages_apart,
    output reg  busy_staged
);

  localparam integer LIFE_W = `MPF_CHASE_LIFE_W;
  localparam [LIFE_W-1:0] LAST = `MPF_CHASE_LIFE_TICKS - 1;

  reg                checked_reg;
  reg                switch_reg;
  reg  [        3:0] state_reg                  [0:ENTRIES-1];
  reg  [ENTRIES-1:0] ending_reg;
  reg  [ LIFE_W-1:0] age_reg                    [0:ENTRIES-1];
  reg  [ LIFE_W-1:0] clock_reg;
  reg  [        5:0] busy_reg                   [0:ENTRIES-1];

  reg  [ENTRIES-1:0] live;
  reg  [ENTRIES-1:0] tick;
  reg  [ENTRIES-1:0] live_reg;
  reg  [ENTRIES-1:0] tick_reg;

  wire               step = checked_reg & rst_n;

  assign clock_ok = ~step | (age_clock == clock_reg + 1'b1);

  // the entry being sent and the entries in the three engine stages
  assign send_held = ~send_valid | (state[send_entry] == SENDING);
  assign stages_busy = (~engine_valid | (state[engine_entry] == BUSY)) &
      (~value_valid | (state[value_entry] == BUSY)) & (~sum_valid | (state[sum_entry] == BUSY));
  assign stages_apart = ~(engine_valid & value_valid & (engine_entry == value_entry)) &
      ~(engine_valid & sum_valid & (engine_entry == sum_entry)) &
      ~(value_valid & sum_valid & (value_entry == sum_entry));

  // one tick per entry every 64 cycles, entry i at count 2 * i
  always @* begin : p_flags
    integer i;

    age_step_ok  = 1'b1;
    age_start_ok = 1'b1;
    last_tick_ok = 1'b1;
    ending_ok    = 1'b1;
    sending_ok   = 1'b1;
    busy_ok      = 1'b1;
    busy_staged  = 1'b1;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      live[i] = (state[i] != FREE) & ~ending[i];
      tick[i] = age_clock == LIFE_W'(2 * i);
      if (step & ~switch_reg & live_reg[i] & (state[i] != FREE) &
          (age[i] != age_reg[i] + {{(LIFE_W - 1) {1'b0}}, tick_reg[i] & (age_reg[i] != LAST)})) begin
        age_step_ok = 1'b0;
      end
      if (step & ((state_reg[i] == FREE) | switch_reg) & (state[i] != FREE) & (age[i] != 0)) begin
        age_start_ok = 1'b0;
      end
      if (step & ~switch_reg & live_reg[i] & tick_reg[i] & (age_reg[i] == LAST) &
          (state[i] != FREE) & ~ending[i]) begin
        last_tick_ok = 1'b0;
      end
      if (step & ending_reg[i] & (state_reg[i] != SENDING) & (state_reg[i] != BUSY) &
          (state[i] != FREE)) begin
        ending_ok = 1'b0;
      end
      if (step & (state_reg[i] == SENDING) & (state[i] == SENDING)) sending_ok = 1'b0;
      if (busy_reg[i] >= BUSY_MAX) busy_ok = 1'b0;
      if ((state[i] == BUSY) & ~(engine_valid & (engine_entry == i[`MPF_CHASE_IDX_W-1:0])) &
          ~(value_valid & (value_entry == i[`MPF_CHASE_IDX_W-1:0])) &
          ~(sum_valid & (sum_entry == i[`MPF_CHASE_IDX_W-1:0]))) begin
        busy_staged = 1'b0;
      end
    end
  end

  always @(posedge clk) begin : p_history
    integer i;

    checked_reg <= rst_n;
    switch_reg  <= ctx_switch;
    clock_reg   <= age_clock;
    ending_reg  <= ending;
    live_reg    <= live;
    tick_reg    <= tick;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      state_reg[i] <= state[i];
      age_reg[i]   <= age[i];
      if (!rst_n || state[i] != BUSY) begin
        busy_reg[i] <= 6'd0;
      end else if (busy_reg[i] != 6'h3f) begin
        busy_reg[i] <= busy_reg[i] + 6'd1;
      end
    end
  end

endmodule
