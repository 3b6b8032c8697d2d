// Commit token injection

interface apl_token_if;

  import apl_pkg::*;

  // Held by the sequencer until taken in an entry slot with no lookup
  logic       request;
  apl_token_t token;
  logic       taken;

  modport sequencer(output request, output token, input taken);
  modport entry(input request, input token, output taken);

endinterface
