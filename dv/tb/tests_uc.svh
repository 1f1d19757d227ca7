// Use-case runs, included into tb_top

  function automatic bit uc_defaults(string name);
    return 1'b0;
  endfunction

  task automatic uc_run(string name, output bit found);
    found = 1'b0;
  endtask
