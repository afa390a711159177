// APB master agent

// The including package defines tile_vif_t, whose interface carries the APB
// signals, and tb_clock.
class apb_master;
  int          tile;
  tile_vif_t   vif;
  bit          busy;
  int unsigned wait_limit = 2000;

  function new(int tile, tile_vif_t vif);
    this.tile = tile;
    this.vif = vif;
  endfunction

  // One access; aborted when the tile is reset during it
  task automatic access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                        output bit [31:0] rdata, output bit slverr, output bit aborted);
    int waited = 0;
    while (busy) @(posedge vif.clk);
    busy = 1;
    aborted = 0;
    rdata = '0;
    slverr = 0;
    @(negedge vif.clk);
    while (!vif.rst_n) @(negedge vif.clk);
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    @(negedge vif.clk);
    vif.penable = 1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        aborted = 1;
        break;
      end
      if (vif.pready) begin
        rdata = vif.prdata;
        slverr = vif.pslverr;
        break;
      end
      waited++;
      if (waited > wait_limit) begin
        $error("[%0d] tile %0d APB access to %h got no PREADY in %0d cycles", tb_clock::mesh_cycle, tile,
               addr, waited);
        aborted = 1;
        break;
      end
    end
    @(negedge vif.clk);
    vif.psel = 0;
    vif.penable = 0;
    busy = 0;
  endtask
endclass
