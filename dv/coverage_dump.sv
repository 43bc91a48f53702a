// The harness owns its context and never writes coverage, so this bound module does it from a final block. Each
// context writes its own file because a test can run the block twice in one process.
module gdv_coverage_dump;
  string test_name = "run";
  int seed = 0;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
  end

  final begin
    string path;
    path = $sformatf("%s/top_%s_%0d", `GDV_COVERAGE_DATA, test_name, seed);
    $c("{ static int count = 0; vlSymsp->_vm_contextp__->coveragep()->write(", path,
       " + \"_\" + std::to_string(count++) + \".dat\"); }");
  end
endmodule

bind gdv_tb_top gdv_coverage_dump u_coverage_dump ();
