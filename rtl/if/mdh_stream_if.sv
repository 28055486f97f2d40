// Valid/ready stream between units; payload held while valid && !ready.
interface mdh_stream_if #(
  parameter type data_t = logic
) ();
  logic  valid;
  logic  ready;
  data_t data;
  modport src(output valid, output data, input ready);
  modport snk(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);
endinterface
