// Cycle watchdog

typedef class gve_tb_env;

class gve_tb_watchdog;
  gve_tb_env envs[$];
  int unsigned idle_limit;
  int unsigned total_limit;
  bit paused;
  local int unsigned last_progress;
  local int unsigned last_change;

  function new(int unsigned idle_limit, int unsigned total_limit);
    this.idle_limit  = idle_limit;
    this.total_limit = total_limit;
  endfunction

  function int unsigned progress();
    int unsigned sum = 0;
    foreach (envs[i]) sum += envs[i].progress();
    return sum;
  endfunction

  // Fail the test when nothing moves for idle_limit cycles or the run is too long
  task run(virtual gve_tb_apb_if vif);
    forever begin
      int unsigned now;
      int unsigned current;
      @(posedge vif.clk);
      now = gve_tb_cycle();
      current = progress();
      if (current != last_progress || paused) begin
        last_progress = current;
        last_change   = now;
      end
      if (now - last_change > idle_limit || now > total_limit) gve_tb_update_cycles(envs);
      if (now - last_change > idle_limit)
        gve_tb_log::fatal($sformatf("watchdog: no progress for %0d cycles", idle_limit));
      if (now > total_limit)
        gve_tb_log::fatal($sformatf("watchdog: total cycle limit %0d reached", total_limit));
    end
  endtask
endclass
