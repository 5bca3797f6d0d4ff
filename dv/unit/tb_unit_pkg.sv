// Unit testbench vector files

package tb_unit_pkg;

  // Take the vector folder from +vectors=DIR
  function automatic string vector_folder(input string bench);
    string folder;
    if (!$value$plusargs("vectors=%s", folder)) begin
      $fatal(1, "%s: give the vector folder with +vectors=DIR", bench);
    end
    return folder;
  endfunction

  // Open a vector file for reading
  function automatic int open_vectors(input string bench, input string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "%s: cannot open %s", bench, path);
    end
    return fd;
  endfunction

  // Read up to the next line that starts with a word, counting every line read
  function automatic bit next_command(input int fd, output string line, output string keyword,
                                      inout int line_number);
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if ($sscanf(line, "%s", keyword) == 1) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

endpackage
