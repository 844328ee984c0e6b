// tracker control of the snoop data buffer
interface bd_snp_data_if;
  import bd_pkg::*;
  // write a core's captured line into an entry's line
  logic wr_valid;
  trk_idx_t wr_entry;
  core_t wr_core;
  // read an entry's line for a completion pass
  logic rd_valid;
  trk_idx_t rd_entry;
  // load the line read in the cycle before into a bank's pass data, or zeros
  logic load_valid;
  bank_t load_bank;
  logic load_data;
  modport trk(
      output wr_valid,
      output wr_entry,
      output wr_core,
      output rd_valid,
      output rd_entry,
      output load_valid,
      output load_bank,
      output load_data
  );
  modport data(
      input wr_valid,
      input wr_entry,
      input wr_core,
      input rd_valid,
      input rd_entry,
      input load_valid,
      input load_bank,
      input load_data
  );
endinterface
