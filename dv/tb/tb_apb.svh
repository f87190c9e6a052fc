// apb4 driver

longint apb_transfers = 0;

task automatic apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                          output bit err);
  int waits = 0;
  s_apb_psel = 1'b1;
  s_apb_penable = 1'b0;
  s_apb_pwrite = write;
  s_apb_paddr = addr;
  s_apb_pwdata = wdata;
  s_apb_pstrb = write ? 4'hf : 4'h0;
  s_apb_pprot = 3'b000;
  tick();
  s_apb_penable = 1'b1;
  #0.1;
  while (!s_apb_pready && waits < 64) begin
    tick();
    #0.1;
    waits++;
  end
  if (!s_apb_pready) fail($sformatf("apb: no pready at 0x%03x", addr));
  rdata = s_apb_prdata;
  err   = s_apb_pslverr;
  if (write && s_apb_pready && !s_apb_pslverr) mpf_acc_write(cycle, int'(addr), int'(wdata));
  apb_transfers++;
  note_progress();
  tick();
  s_apb_psel = 1'b0;
  s_apb_penable = 1'b0;
  s_apb_pwrite = 1'b0;
endtask

task automatic apb_write(bit [11:0] addr, bit [31:0] data, output bit err);
  bit [31:0] unused;
  apb_access(1'b1, addr, data, unused, err);
endtask

task automatic apb_read(bit [11:0] addr, output bit [31:0] data, output bit err);
  apb_access(1'b0, addr, 32'h0, data, err);
endtask

task automatic apb_write_ok(bit [11:0] addr, bit [31:0] data);
  bit err;
  apb_write(addr, data, err);
  if (err) fail($sformatf("apb: write 0x%03x gave pslverr", addr));
endtask

task automatic apb_read_ok(bit [11:0] addr, output bit [31:0] data);
  bit err;
  apb_read(addr, data, err);
  if (err) fail($sformatf("apb: read 0x%03x gave pslverr", addr));
endtask

longint counter_value[`MPF_NUM_CNT];

task automatic read_counters();
  bit [31:0] data;
  for (int i = 0; i < `MPF_NUM_CNT; i++) begin
    apb_read_ok(12'(`MPF_REG_CNT_BASE + 4 * i), data);
    counter_value[i] = longint'(data);
  end
endtask
