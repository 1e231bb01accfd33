// Egress buffer reservation of one port, held by that port's framer.
interface tmb_reserve_if;
  logic       request;  // held until granted
  logic [6:0] words;
  logic       grant;  // one cycle, the reservation is taken
  logic       release_valid;
  logic [6:0] release_words;

  modport framer(
      output request,
      output words,
      input grant,
      output release_valid,
      output release_words
  );
  modport egress(
      input request,
      input words,
      output grant,
      input release_valid,
      input release_words
  );
endinterface
