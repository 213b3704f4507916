// The library tests again, with the RAM wrappers mapped onto macro models
module tb_lib_macros;
  tb_lib u_tb_lib ();
endmodule
