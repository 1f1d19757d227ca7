// Decoder outcome tests at raw bit error rates, included into tb_top

  function automatic bit ecc_defaults(string name);
    return 1'b0;
  endfunction

  task automatic ecc_run(string name, output bit found);
    found = 1'b0;
  endtask
