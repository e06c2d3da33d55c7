// Coverage data writer for the coverage builds
module mw_cov_dump;
  // The test programs write no coverage data, so we write it from final, into MW_COV_DIR with
  // one file per model and process. The count is static in the C++ so that two models run one
  // after the other in one process do not overwrite each other's file. Without MW_COV_DIR
  // (a test run by hand) nothing is written.
  final begin
    $c("{ static int count = 0; const char* dir = std::getenv(\"MW_COV_DIR\");",
       " if (dir) Verilated::threadContextp()->coveragep()->write(std::string(dir)",
       " + \"/model_\" + std::to_string(::getpid()) + \"_\" + std::to_string(count++)",
       " + \".dat\"); }");
  end
endmodule
