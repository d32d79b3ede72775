package dbf_model_pkg;

  // construction
  import "DPI-C" function chandle dbf_dpi_new(
    input int lanes,
    input int bank_depth,
    input int array_rows,
    input int array_cols,
    input int rowreg_depth,
    input int num_moduli
  );
  import "DPI-C" function void dbf_dpi_free(input chandle model);
  import "DPI-C" function void dbf_dpi_set_cluster_id(input chandle model, input int cluster_id);
  import "DPI-C" function void dbf_dpi_set_units(input chandle model, input int units_present);

  // execution
  import "DPI-C" function int dbf_dpi_exec(
    input chandle model,
    input bit [255:0] instr,
    input int ring,
    output bit [15:0] status
  );
  import "DPI-C" function void dbf_dpi_reset(input chandle model, input int soft_reset);
  import "DPI-C" function int dbf_dpi_poisoned(input chandle model, input int buffer);

  // scratchpad, row register file and modulus table
  import "DPI-C" function int unsigned dbf_dpi_spm_read(
    input chandle model,
    input int row,
    input int lane
  );
  import "DPI-C" function void dbf_dpi_spm_write(
    input chandle model,
    input int row,
    input int lane,
    input int unsigned word
  );
  import "DPI-C" function int dbf_dpi_spm_defined(input chandle model, input int row);
  import "DPI-C" function int dbf_dpi_spm_word_defined(
    input chandle model,
    input int row,
    input int lane
  );
  import "DPI-C" function int unsigned dbf_dpi_rowreg_read(
    input chandle model,
    input int array_row,
    input int word
  );
  import "DPI-C" function int dbf_dpi_mod_loaded(input chandle model, input int index);
  import "DPI-C" function int unsigned dbf_dpi_mod_q(input chandle model, input int index);

  // memory image
  import "DPI-C" function void dbf_dpi_mem_write_beat(
    input chandle model,
    input longint unsigned addr,
    input bit [511:0] data,
    input bit [63:0] strobe
  );
  import "DPI-C" function void dbf_dpi_mem_read_beat(
    input chandle model,
    input longint unsigned addr,
    output bit [511:0] data
  );
  import "DPI-C" function int dbf_dpi_mem_defined(
    input chandle model,
    input longint unsigned addr,
    input int len
  );
  import "DPI-C" function void dbf_dpi_mem_error(
    input chandle model,
    input longint unsigned base,
    input longint unsigned len,
    input int resp
  );
  import "DPI-C" function void dbf_dpi_mem_error_clear(input chandle model);

  // exchange
  import "DPI-C" function void dbf_dpi_xch_supply(
    input chandle model,
    input int peer,
    input int tag,
    input int unsigned words[]
  );
  import "DPI-C" function int dbf_dpi_xch_take(
    input chandle model,
    output int peer,
    output int tag,
    inout int unsigned words[]
  );
  import "DPI-C" function void dbf_dpi_xch_fail(
    input chandle model,
    input int peer,
    input int tag,
    input int status
  );
  import "DPI-C" function void dbf_dpi_xch_link(input chandle first, input chandle second);

  // reference hash
  import "DPI-C" function void dbf_dpi_shake128(
    input byte unsigned message[],
    input int length,
    inout byte unsigned digest[]
  );

endpackage
