// Passes when a model check written by the generator step reports success
module gnl_tb_result;
  initial begin
    int    fd;
    string line;
    string last;
    last = "";
    fd   = $fopen("model_result.txt", "r");
    if (fd == 0) begin
      $display("ERROR: model_result.txt was not written");
      $display("TEST FAILED");
    end else begin
      while ($fgets(line, fd) != 0) begin
        $write("%s", line);
        last = line;
      end
      $fclose(fd);
      if (last == "all checks passed\n") $display("TEST PASSED");
      else $display("TEST FAILED");
    end
    $finish;
  end
endmodule
