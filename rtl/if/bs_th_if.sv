// Detection threshold from one stream's bs_adm to bs_nms. The value applies to the
// frame whose tag is given and to later frames until the next update.
interface bs_th_if;
  import bs_pkg::*;

  logic [RESP_W-1:0] threshold;
  logic [FTAG_W-1:0] frame;

  modport src(output threshold, frame);
  modport dst(input threshold, frame);
endinterface
