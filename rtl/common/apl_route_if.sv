// Walk to result stage hand-off

interface apl_route_if;

  import apl_pkg::*;

  apl_walk_result_t walk;
  apl_token_t       token;

  modport source(output walk, output token);
  modport sink(input walk, input token);

endinterface
