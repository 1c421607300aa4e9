module tb_ecc_vectors;

  import "DPI-C" function int lh_ecc_check_vectors(input string path);

  initial begin
    string path = "dv/tests/cases/ecc_vectors.txt";
    string erasure_path = "dv/tests/cases/ecc_erasure_vectors.txt";
    int mismatches;
    int erasure_mismatches;
    void'($value$plusargs("vectors=%s", path));
    void'($value$plusargs("erasure_vectors=%s", erasure_path));
    mismatches = lh_ecc_check_vectors(path);
    erasure_mismatches = lh_ecc_check_vectors(erasure_path);
    if (mismatches == 0 && erasure_mismatches == 0) $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d vectors and %0d erasure vectors differ from the model",
               mismatches, erasure_mismatches);
    $finish;
  end

endmodule
