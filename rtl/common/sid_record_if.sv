interface sid_record_if;
  import sid_pkg::*;

  logic valid;
  logic [CAP_RECORD_W-1:0] data;

  modport dp(output valid, data);
  modport cap(input valid, data);

endinterface
