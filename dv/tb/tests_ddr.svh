// NV-DDR3 bring-up and channel tests, included into tb_top

  function automatic bit ddr_defaults(string name);
    return 1'b0;
  endfunction

  task automatic ddr_run(string name, output bit found);
    found = 1'b0;
  endtask
