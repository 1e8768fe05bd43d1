task automatic t_dispatch_inject(input string name, inout bit found);
  case (name)
    default: ;
  endcase
endtask
