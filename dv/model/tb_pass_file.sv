module tb_pass_file;

  string test_dir;
  string path;
  string verdict;
  int fd;
  int count;

  initial begin
    if (!$value$plusargs("test_dir=%s", test_dir)) begin
      $fatal(1, "tb_pass_file: +test_dir not given");
    end
    path = {test_dir, "/result.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_pass_file: %s is missing", path);
    end
    count = $fscanf(fd, "%s", verdict);
    $fclose(fd);
    if (count != 1 || verdict != "PASS") begin
      $fatal(1, "tb_pass_file: %s does not say PASS", path);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
