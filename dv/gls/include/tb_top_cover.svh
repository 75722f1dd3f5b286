// Coverage tests on the netlist

// Refuse both tests because their file reads the time base registers, which a netlist does not
// keep, so it is left out of the netlist build
task automatic test_cover_sync();
  fail_now("cover_sync is left out of the netlist build");
endtask

task automatic test_cover_host();
  fail_now("cover_host is left out of the netlist build");
endtask
