// Testbench base classes

package gq_tb_pkg;
  import gq_pkg::*;

  // Check bookkeeping shared by every test
  class gq_report;
    static int unsigned checks = 0;
    static int unsigned errors = 0;
    static int unsigned max_errors = 20;

    static function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= max_errors) $display("[%0t] ERROR %s", $time, what);

        // End a failing run at once when asked, because the mutant runner needs only the verdict
        if ($test$plusargs("STOP_AT_ERROR")) begin
          $display("[%0t] stopping at the first error (+STOP_AT_ERROR)", $time);
          $display("TEST stopped: %0d checks, %0d errors", checks, errors);
          $display("0 passed, 1 failed");
          $finish;
        end
      end
    endfunction

    static function void error(string what);
      check(1'b0, what);
    endfunction

    static function void info(string what);
      $display("[%0t] %s", $time, what);
    endfunction

    // Close the run with the plain summary line
    static function void finish(string test);
      if (checks == 0) begin
        $display("[%0t] ERROR test %s made no checks", $time, test);
        errors++;
      end
      $display("TEST %s: %0d checks, %0d errors", test, checks, errors);
      $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
      $finish;
    endfunction
  endclass

  // APB4 master
  class gq_apb_driver;
    virtual gq_apb_vif vif;

    function new(virtual gq_apb_vif vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.cb.psel <= 1'b0;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite <= 1'b0;
      vif.cb.paddr <= '0;
      vif.cb.pwdata <= '0;
      vif.cb.pstrb <= '0;
    endtask

    task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
      int unsigned waits = 0;
      vif.cb.psel <= 1'b1;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite <= write;
      vif.cb.paddr <= addr;
      vif.cb.pwdata <= wdata;
      vif.cb.pstrb <= write ? strb : 4'h0;
      @(vif.cb);
      vif.cb.penable <= 1'b1;
      @(vif.cb);
      while (vif.cb.pready !== 1'b1) begin
        waits++;
        if (waits > 64) begin
          gq_report::error($sformatf("APB access to 0x%03x never completed", addr));
          break;
        end
        @(vif.cb);
      end
      rdata = vif.cb.prdata;
      slverr = vif.cb.pslverr;
      vif.cb.psel <= 1'b0;
      vif.cb.penable <= 1'b0;
    endtask

    task automatic write(input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hF);
      logic [31:0] unused;
      logic err;
      access(1'b1, addr, data, strb, unused, err);
      gq_report::check(err === 1'b0, $sformatf("APB write 0x%03x answered pslverr", addr));
    endtask

    task automatic read(input logic [11:0] addr, output logic [31:0] data);
      logic err;
      access(1'b0, addr, '0, 4'h0, data, err);
      gq_report::check(err === 1'b0, $sformatf("APB read 0x%03x answered pslverr", addr));
    endtask
  endclass

endpackage
