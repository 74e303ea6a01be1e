// Fill flow control between ingress, the Hough array and the scan

interface otf_fill_ctl_if;
  logic hold;
  logic ready;
  logic release_valid;
  logic release_buf;

  modport ingress(input hold, ready, release_valid, release_buf);
  modport hough(output hold, ready);
  modport scan(output release_valid, release_buf);
endinterface
