// Host table and ACL results at the result stage

interface apl_side_if;

  import apl_pkg::*;

  apl_host_result_t host;
  apl_acl_result_t  acl;

  modport host_source(output host);
  modport acl_source(output acl);
  modport merge(input host, input acl);

endinterface
