interface vgd_stream_if #(
    parameter type T = logic
);
  logic valid;
  logic ready;
  T     data;

  modport source(output valid, output data, input ready);
  modport sink(input valid, input data, output ready);
  modport monitor(input valid, input data, input ready);
endinterface
