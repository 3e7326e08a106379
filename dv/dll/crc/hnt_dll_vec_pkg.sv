// Readers of the generated LCRC and DLLP CRC16 vector files.
package hnt_dll_vec_pkg;

  class lcrc_vector;
    logic [11:0] seq;
    logic [31:0] dw[$];  // TLP DWs, byte 0 in bits 7:0
    logic [31:0] lcrc;

    function automatic void bytes(ref byte unsigned out[$]);
      out.delete();
      foreach (dw[i]) for (int b = 0; b < 4; b++) out.push_back(dw[i][8*b+:8]);
    endfunction
  endclass

  class crc16_vector;
    logic [31:0] body;  // DLLP byte 0 in bits 7:0
    logic [15:0] crc;
  endclass

  // LINE SPLITTING
  function automatic void split_fields(input string line, ref string fields[$]);
    int start;
    fields.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      byte c;
      c = (i < line.len()) ? line.getc(i) : 8'h20;
      if (c == 8'h20 || c == 8'h09 || c == 8'h0a || c == 8'h0d) begin
        if (start >= 0) fields.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic logic [31:0] hex_wire_dw(input string text);
    logic [31:0] msb_first;
    msb_first = text.atohex();
    return {msb_first[7:0], msb_first[15:8], msb_first[23:16], msb_first[31:24]};
  endfunction

  function automatic bit skip_line(input string fields[$]);
    if (fields.size() == 0) return 1'b1;
    return fields[0].getc(0) == "#";
  endfunction

  // LCRC VECTORS
  // Line: sequence number, TLP bytes in wire order, LCRC DW.
  function automatic int load_lcrc(input string path, ref lcrc_vector vectors[$]);
    int    fd;
    string line;
    string fields[$];
    vectors.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      return -1;
    end
    while ($fgets(line, fd) > 0) begin
      lcrc_vector vector;
      split_fields(line, fields);
      if (skip_line(fields)) continue;
      if (fields.size() != 3 || fields[1].len() % 8 != 0 || fields[1].len() == 0) begin
        $error("unparsed line in %s: %s", path, line);
        $fclose(fd);
        return -1;
      end
      vector = new();
      vector.seq = 12'(fields[0].atohex());
      vector.lcrc = 32'(fields[2].atohex());
      for (int i = 0; i < fields[1].len(); i += 8) begin
        vector.dw.push_back(hex_wire_dw(fields[1].substr(i, i + 7)));
      end
      vectors.push_back(vector);
    end
    $fclose(fd);
    return vectors.size();
  endfunction

  // CRC16 VECTORS
  // Line: DLLP bytes 0 to 3 in wire order, CRC16 field.
  function automatic int load_crc16(input string path, ref crc16_vector vectors[$]);
    int    fd;
    string line;
    string fields[$];
    vectors.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      return -1;
    end
    while ($fgets(line, fd) > 0) begin
      crc16_vector vector;
      split_fields(line, fields);
      if (skip_line(fields)) continue;
      if (fields.size() != 2 || fields[0].len() != 8 || fields[1].len() != 4) begin
        $error("unparsed line in %s: %s", path, line);
        $fclose(fd);
        return -1;
      end
      vector = new();
      vector.body = hex_wire_dw(fields[0]);
      vector.crc = 16'(fields[1].atohex());
      vectors.push_back(vector);
    end
    $fclose(fd);
    return vectors.size();
  endfunction

endpackage
