// Command queue order, dispatcher to commit sequencer

interface apl_order_if;

  import apl_pkg::*;

  logic                     valid;
  logic                     ready;
  logic [EngineIdWidth-1:0] engine;
  logic [     SeqWidth-1:0] seq;

  modport dispatcher(output valid, input ready, output engine, output seq);
  modport sequencer(input valid, output ready, input engine, input seq);

endinterface
