// Constrained-random mixed traffic tests, included into tb_top

  function automatic bit random_defaults(string name);
    return 1'b0;
  endfunction

  task automatic random_run(string name, output bit found);
    found = 1'b0;
  endtask
