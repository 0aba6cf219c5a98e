// Statistics: tests and checks

task automatic stat_test(string name, output bit found);
  found = 0;
endtask
