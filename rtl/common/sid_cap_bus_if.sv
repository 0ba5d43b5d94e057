interface sid_cap_bus_if;
  import sid_pkg::*;

  // one read of the capture window at a time
  logic read;
  logic [CAP_SLOT_W-1:0] slot;
  logic [CAP_WORD_W-1:0] word;
  logic busy;
  logic done;
  logic error;
  sid_word_t rdata;

  modport host(output read, slot, word, input busy, done, error, rdata);
  modport cap(input read, slot, word, output busy, done, error, rdata);

endinterface
