// Checks the testbench's bit-serial CRC functions and the package's dllp_crc16 against generated vectors.
module hnt_dll_crc_tb;
  import hnt_dll_vec_pkg::*;

  logic   clk;
  longint cycle;
  int     errors;
  int     checks;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // WATCHDOG
  // The functions run in zero time, so the check of a whole file must finish
  // within a few cycles.
  always @(posedge clk) begin
    if (cycle > 1000) begin
      $display("watchdog: %0d cycles, %0d checks, %0d errors", cycle, checks, errors);
      $fatal(1, "watchdog expired");
    end
  end

  // LCRC
  task automatic check_lcrc(input string path, input int min_vectors);
    lcrc_vector vectors[$];
    byte unsigned tlp[$];
    logic [31:0] seen;
    int count;
    count = load_lcrc(path, vectors);
    if (count < min_vectors) begin
      $error("%s: %0d LCRC vectors, expected at least %0d", path, count, min_vectors);
      errors++;
      return;
    end
    foreach (vectors[i]) begin
      vectors[i].bytes(tlp);
      seen = hnt_dll_crc_ref_pkg::lcrc_bitserial(vectors[i].seq, tlp);
      checks++;
      if (seen !== vectors[i].lcrc) begin
        $error("lcrc_bitserial vector %0d (seq %03h, %0d DWs): %08h, expected %08h", i,
               vectors[i].seq, vectors[i].dw.size(), seen, vectors[i].lcrc);
        errors++;
      end
    end
    $display("%0d LCRC vectors checked", count);
  endtask

  // CRC16
  task automatic check_crc16(input string path, input int min_vectors);
    crc16_vector vectors[$];
    logic [15:0] serial;
    logic [15:0] package_crc;
    byte unsigned body[4];
    int count;
    count = load_crc16(path, vectors);
    if (count < min_vectors) begin
      $error("%s: %0d CRC16 vectors, expected at least %0d", path, count, min_vectors);
      errors++;
      return;
    end
    foreach (vectors[i]) begin
      for (int b = 0; b < 4; b++) body[b] = vectors[i].body[8*b+:8];
      serial = hnt_dll_crc_ref_pkg::crc16_bitserial(body);
      package_crc = hnt_dll_pkg::dllp_crc16(vectors[i].body);
      checks += 2;
      if (serial !== vectors[i].crc) begin
        $error("crc16_bitserial %08h: %04h, expected %04h", vectors[i].body, serial,
               vectors[i].crc);
        errors++;
      end
      if (package_crc !== vectors[i].crc) begin
        $error("dllp_crc16 %08h: %04h, expected %04h", vectors[i].body, package_crc,
               vectors[i].crc);
        errors++;
      end
    end
    $display("%0d CRC16 vectors checked", count);
  endtask

  // TEST
  initial begin
    string lcrc_path;
    string crc16_path;
    errors = 0;
    checks = 0;
    if (!$value$plusargs("LCRC_VECTORS=%s", lcrc_path)) begin
      lcrc_path = "dv/tests/cases/dll_lcrc_vectors.txt";
    end
    if (!$value$plusargs("CRC16_VECTORS=%s", crc16_path)) begin
      crc16_path = "dv/tests/cases/dll_crc16_vectors.txt";
    end
    @(posedge clk);
    check_lcrc(lcrc_path, 300);
    check_crc16(crc16_path, 300);
    @(posedge clk);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks >= 900) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
