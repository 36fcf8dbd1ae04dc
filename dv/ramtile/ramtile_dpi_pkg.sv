// Testbench hooks of the RAM macro models.
package ramtile_dpi_pkg;

  import "DPI-C" function int ramtile_macro_register(
    input string path,
    input int two_port,
    input int words,
    input int bits
  );

  import "DPI-C" function void ramtile_macro_access(
    input int id,
    input int is_read,
    input int is_write
  );

  import "DPI-C" function int ramtile_noise();

endpackage
