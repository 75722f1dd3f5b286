// Media access tests on the netlist

// Refuse the test because it reads the media access registers, which a netlist does not keep
task automatic test_media_shadow_stop();
  fail_now("media_shadow_stop is left out of the netlist build");
endtask
