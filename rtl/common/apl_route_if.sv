// Walk and extension to result stage hand-off

interface apl_route_if;

  import apl_pkg::*;

  apl_walk_result_t walk;
  apl_token_t       token;
  apl_ext_result_t  ext;

  modport source(output walk, output token);
  modport ext_source(output ext);
  modport sink(input walk, input token, input ext);

endinterface
