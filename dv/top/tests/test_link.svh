// Link errors injected on the ring

task automatic test_link_errors();
  tb_error("the ring hop signals are not documented yet, so no link error can be injected");
  finish("link_errors");
endtask
