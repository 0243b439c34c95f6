// Types shared by the AXI4 memory model and the testbenches that read its log
package bz_tb_axi_pkg;

  // One burst as the memory saw it, cycles counted from time 0
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    logic [1:0]      resp;
    longint unsigned valid_cycle;
    longint unsigned aw_cycle;
    longint unsigned w_first_cycle;
    longint unsigned w_last_cycle;
    longint unsigned b_cycle;
    int unsigned     number;
  } bz_tb_burst_t;

endpackage
