// Product buffer link between the two DML units

interface mrs_prod_if;
  import mrs_pkg::*;
endinterface
