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

  // Random word of any width, drawn 32 bits at a time
  /* verilator lint_off DECLFILENAME */
  class ramtile_noise_word #(
      int BITS = 32
  );
    static function automatic logic [BITS-1:0] draw();
      logic [BITS+31:0] noise;
      noise = '0;
      for (int chunk = 0; chunk < BITS; chunk = chunk + 32) begin
        noise = {noise[BITS-1:0], ramtile_noise()};
      end
      return noise[BITS-1:0];
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
