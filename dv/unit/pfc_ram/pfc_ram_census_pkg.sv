// Paths of the macro models built in one simulation.
package pfc_ram_census_pkg;

  string paths[$];

  function automatic void record(string path);
    paths.push_back(path);
  endfunction

  function automatic int unsigned count_under(string prefix);
    int unsigned count = 0;
    foreach (paths[index]) begin
      if (paths[index].substr(0, prefix.len() - 1) == prefix) count++;
    end
    return count;
  endfunction

endpackage
