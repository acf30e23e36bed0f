// CONFIGURATION ACCESS
// The including bench names the unit's configuration handshake cfg_valid, cfg_ready, cfg_rdata
// and cfg_err, and sets CFG_TIMEOUT.
task automatic cfg_access(input bit write, input int unsigned addr, input int unsigned data,
                          input int unsigned exp_data, input int unsigned exp_err);
  int waited;
  @(negedge clk);
  cfg_addr = addr[13:0];
  cfg_wdata = data;
  cfg_write = write;
  cfg_valid = 1'b1;
  waited = 0;
  do begin
    @(posedge clk);
    #1;
    waited++;
  end while (!cfg_ready && waited < CFG_TIMEOUT);
  if (!cfg_ready) fail($sformatf("no answer to access %h", addr));
  else begin
    if (cfg_err != exp_err[0])
      fail($sformatf("access %h err %0d, expected %0d", addr, cfg_err, exp_err));
    if (!write && cfg_rdata != exp_data)
      fail($sformatf("read %h = %h, expected %h", addr, cfg_rdata, exp_data));
  end
  @(posedge clk);
  #1;
  cfg_valid = 1'b0;
  cfg_write = 1'b0;
endtask
