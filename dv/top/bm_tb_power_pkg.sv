// Enable activity collected by the power probes and read by the power tests
package bm_tb_power_pkg;

  string watched[$];
  string active_now[$];
  longint unsigned cycle;
  longint unsigned last_active[string];
  int unsigned active_history[$];
  int unsigned history_limit = 4096;

  bit duty_running;
  longint unsigned duty_cycles;
  longint unsigned pad_stage_cycles;
  longint unsigned mask_core_cycles;
  int unsigned pad_stages;
  int unsigned mask_cores;

  // Probes

  function automatic void watch(string name);
    watched.push_back(name);
  endfunction

  function automatic void enabled(string name);
    active_now.push_back(name);
  endfunction

  // Enables sampled during reset do not count
  function automatic void close_cycle(bit in_reset);
    if (!in_reset) foreach (active_now[i]) last_active[active_now[i]] = cycle;
    active_history.push_back(in_reset ? 0 : active_now.size());
    if (active_history.size() > history_limit) void'(active_history.pop_front());
    active_now.delete();
    cycle++;
  endfunction

  function automatic void stage_sample(int unsigned pad_active, int unsigned pad_total,
                                       int unsigned mask_active, int unsigned mask_total);
    pad_stages = pad_total;
    mask_cores = mask_total;
    if (!duty_running) return;
    duty_cycles++;
    pad_stage_cycles += 64'(pad_active);
    mask_core_cycles += 64'(mask_active);
  endfunction

  // Idle check

  // Enable-cycles summed over the last cycles closed
  function automatic int unsigned active_in_window(int unsigned cycles);
    int unsigned total = 0;
    int first = active_history.size() - int'(cycles);
    if (first < 0) first = 0;
    for (int i = first; i < active_history.size(); i++) total += active_history[i];
    return total;
  endfunction

  // Set when any watched enable was active in the last cycles closed
  function automatic bit idle_check(int unsigned cycles);
    return active_in_window(cycles) != 0 || active_history.size() < cycles;
  endfunction

  function automatic string active_names(int unsigned cycles);
    string names = "";
    foreach (last_active[name]) begin
      if (last_active[name] + 64'(cycles) >= cycle) names = {names, " ", name};
    end
    return names;
  endfunction

  // AES stage duty

  function automatic void duty_start();
    duty_running = 1;
    duty_cycles = 0;
    pad_stage_cycles = 0;
    mask_core_cycles = 0;
  endfunction

  function automatic void duty_stop();
    duty_running = 0;
  endfunction

  function automatic real pad_duty();
    if (duty_cycles == 0 || pad_stages == 0) return 0.0;
    return real'(pad_stage_cycles) / (real'(duty_cycles) * real'(pad_stages));
  endfunction

  function automatic real mask_duty();
    if (duty_cycles == 0 || mask_cores == 0) return 0.0;
    return real'(mask_core_cycles) / (real'(duty_cycles) * real'(mask_cores));
  endfunction

  // Average over every AES stage enable, pad stages and mask cores alike
  function automatic real stage_duty();
    if (duty_cycles == 0 || pad_stages + mask_cores == 0) return 0.0;
    return real'(pad_stage_cycles + mask_core_cycles) /
          (real'(duty_cycles) * real'(pad_stages + mask_cores));
  endfunction

endpackage
