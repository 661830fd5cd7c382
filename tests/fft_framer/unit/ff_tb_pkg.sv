// Helpers shared by the fft_framer unit and top-level benches: the case lists of
// tests/cases (one seed name a line, '#' starts a comment) and error bookkeeping.

package ff_tb_pkg;

  // Names of a case list, +cases=<dir> naming the folder; an unreadable or empty
  // list is a failure, never an empty run.
  function automatic void read_cases(input string list, output string names[$]);
    string dir;
    string path;
    string line;
    int fd;
    names = {};
    if (!$value$plusargs("cases=%s", dir)) dir = "tests/cases";
    path = {dir, "/", list, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: case list %s not readable", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      string name;
      name = "";
      for (int pos = 0; pos < line.len(); pos++) begin
        if (line[pos] == "#") break;
        if (line[pos] != " " && line[pos] != "\t" && line[pos] != "\n" && line[pos] != "\r")
          name = {name, line.substr(pos, pos)};
      end
      if (name.len() > 0) names.push_back(name);
    end
    $fclose(fd);
    if (names.size() == 0) $fatal(1, "TEST FAILED: case list %s is empty", path);
  endfunction

endpackage
