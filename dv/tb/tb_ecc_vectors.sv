module tb_ecc_vectors;

  import "DPI-C" function int lh_ecc_check_vectors(input string path);

  initial begin
    string path = "dv/tests/cases/ecc_vectors.txt";
    int mismatches;
    void'($value$plusargs("vectors=%s", path));
    mismatches = lh_ecc_check_vectors(path);
    if (mismatches == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d vectors differ from the model", mismatches);
    $finish;
  end

endmodule
