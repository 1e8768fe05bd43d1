task automatic t_dispatch_dev_scrub(input string name, inout bit found);
  case (name)
    default: ;
  endcase
endtask
