// Suspend bound tests, included into tb_top

  function automatic bit bound_defaults(string name);
    case (name)
      default: return 1'b0;
    endcase
  endfunction

  task automatic bound_run(string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
