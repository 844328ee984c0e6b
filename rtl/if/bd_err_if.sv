// error report into the log
interface bd_err_if;
  import bd_pkg::*;
  logic valid;
  err_rec_t rec;
  modport src(output valid, output rec);
  modport log(input valid, input rec);
endinterface
