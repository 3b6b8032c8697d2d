// Engine to commit sequencer

interface apl_commit_if;

  import apl_pkg::*;

  // Old blocks unlinked by the pending commit, filed before the request
  logic            free_valid;
  logic            free_ready;
  apl_free_t       free;

  // Commit request, granted in command queue order
  logic            req_valid;
  logic            req_ready;
  apl_table_t      req_table;
  logic            req_unlinks;
  logic            req_last;
  apl_completion_t req_completion;

  modport engine(
      output free_valid,
      input free_ready,
      output free,
      output req_valid,
      input req_ready,
      output req_table,
      output req_unlinks,
      output req_last,
      output req_completion
  );
  modport sequencer(
      input free_valid,
      output free_ready,
      input free,
      input req_valid,
      output req_ready,
      input req_table,
      input req_unlinks,
      input req_last,
      input req_completion
  );

endinterface
