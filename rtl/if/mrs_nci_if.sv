// NCI map write port from Doppler into the CFAR map

interface mrs_nci_if;
  import mrs_pkg::*;

  logic                  wr;
  logic [NCI_ADDR_W-1:0] addr;
  logic [NCI_W-1:0]      data;

  modport doppler(output wr, output addr, output data);
  modport cfar(input wr, input addr, input data);

endinterface
