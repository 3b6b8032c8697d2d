// Front end to walk hand-off

interface apl_entry_if;

  import apl_pkg::*;

  apl_lookup_t lookup;
  apl_token_t  token;

  modport source(output lookup, output token);
  modport sink(input lookup, input token);

endinterface
