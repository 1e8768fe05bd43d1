task automatic t_dispatch_dev_inject(input string name, inout bit found);
  case (name)
    default: ;
  endcase
endtask
