// Unit test of eb_crc16_step against frames from crc16_vectors.py
module eb_crc16_step_tb;

  logic [15:0] crc;
  logic [15:0] word;
  logic [15:0] crc_next;

  eb_crc16_step u_dut (
      .crc     (crc),
      .word    (word),
      .crc_next(crc_next)
  );

  initial begin
    string        path;
    int           file;
    int           words;
    logic  [15:0] expected;
    int           frames;
    int           errors;

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "eb_crc16_step_tb: no +vectors=FILE given");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "eb_crc16_step_tb: cannot open %s", path);
    end

    frames = 0;
    errors = 0;
    while ($fscanf(
        file, "%h %h", words, expected
    ) == 2) begin
      crc = 16'hffff;
      for (int i = 0; i < words; i++) begin
        if ($fscanf(file, "%h", word) != 1) begin
          $fatal(1, "eb_crc16_step_tb: frame %0d is cut short", frames);
        end
        #1;
        crc = crc_next;
      end
      if (crc != expected) begin
        errors++;
        if (errors <= 10) begin
          $error("eb_crc16_step_tb: frame %0d of %0d words gave %h, expected %h", frames, words,
                 crc, expected);
        end
      end
      frames++;
    end
    $fclose(file);

    if (frames == 0) begin
      $fatal(1, "eb_crc16_step_tb: no frames in %s", path);
    end
    if (errors != 0) begin
      $fatal(1, "eb_crc16_step_tb: %0d of %0d frames wrong", errors, frames);
    end
    $display("eb_crc16_step_tb: %0d frames checked", frames);
    $display("PASS eb_crc16_step_tb");
    $finish;
  end

endmodule
