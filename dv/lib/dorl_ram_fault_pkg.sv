// fault hooks of the behavioural RAM models, compiled only into testbenches
package dorl_ram_fault_pkg;

  import "DPI-C" function int unsigned dorl_ram_register(
    input string path,
    input int unsigned kind,
    input int unsigned depth,
    input int unsigned width
  );

  // how many bits (0 to 3) to flip in the word being written, and where
  import "DPI-C" function int unsigned dorl_ram_write_hook(
    input int unsigned id,
    input int unsigned addr,
    output int unsigned pos0,
    output int unsigned pos1,
    output int unsigned pos2
  );

endpackage
