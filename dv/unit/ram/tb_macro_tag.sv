// Counts the ASAP7 macro models a wrapper instantiates: a tag bound into every macro model
// records its type and path, so a bench can compare a tiling with the area rule's.
package tb_macro_pkg;
  string macro_types[$];
  string macro_paths[$];

  function automatic void register_macro(string macro_type, string path);
    macro_types.push_back(macro_type);
    macro_paths.push_back(path);
  endfunction

  function automatic bit path_under(string path, string scope);
    if (path.len() < scope.len()) return 1'b0;
    for (int i = 0; i + scope.len() <= path.len(); i++) begin
      if (path.substr(i, i + scope.len() - 1) == scope) return 1'b1;
    end
    return 1'b0;
  endfunction

  // macros of one type (or of any type, "") whose path contains scope
  function automatic int count_under(string scope, string macro_type);
    int n = 0;
    foreach (macro_paths[i]) begin
      if (path_under(macro_paths[i], scope) && (macro_type == "" || macro_types[i] == macro_type)) begin
        n++;
      end
    end
    return n;
  endfunction
endpackage

module tb_macro_tag #(
    parameter string MACRO_TYPE = ""
) ();
  initial tb_macro_pkg::register_macro(MACRO_TYPE, $sformatf("%m"));
endmodule

`ifdef KM_ASAP7_MACROS
bind fakeregfile_32x46 tb_macro_tag #(.MACRO_TYPE("fakeregfile_32x46")) u_tb_macro_tag ();
bind fakeregfile_64x64 tb_macro_tag #(.MACRO_TYPE("fakeregfile_64x64")) u_tb_macro_tag ();
bind fakeregfile_128x64 tb_macro_tag #(.MACRO_TYPE("fakeregfile_128x64")) u_tb_macro_tag ();
bind fakeram7_64x21 tb_macro_tag #(.MACRO_TYPE("fakeram7_64x21")) u_tb_macro_tag ();
bind fakeram7_64x25 tb_macro_tag #(.MACRO_TYPE("fakeram7_64x25")) u_tb_macro_tag ();
bind fakeram7_64x28 tb_macro_tag #(.MACRO_TYPE("fakeram7_64x28")) u_tb_macro_tag ();
bind fakeram7_64x256 tb_macro_tag #(.MACRO_TYPE("fakeram7_64x256")) u_tb_macro_tag ();
bind fakeram7_128x64 tb_macro_tag #(.MACRO_TYPE("fakeram7_128x64")) u_tb_macro_tag ();
bind fakeram7_256x32 tb_macro_tag #(.MACRO_TYPE("fakeram7_256x32")) u_tb_macro_tag ();
bind fakeram7_256x34 tb_macro_tag #(.MACRO_TYPE("fakeram7_256x34")) u_tb_macro_tag ();
bind fakeram7_256x256 tb_macro_tag #(.MACRO_TYPE("fakeram7_256x256")) u_tb_macro_tag ();
bind fakeram7_2048x39 tb_macro_tag #(.MACRO_TYPE("fakeram7_2048x39")) u_tb_macro_tag ();
bind fakeram_32x46 tb_macro_tag #(.MACRO_TYPE("fakeram_32x46")) u_tb_macro_tag ();
bind fakeram_64x20 tb_macro_tag #(.MACRO_TYPE("fakeram_64x20")) u_tb_macro_tag ();
bind fakeram_64x22 tb_macro_tag #(.MACRO_TYPE("fakeram_64x22")) u_tb_macro_tag ();
bind fakeram_256x64 tb_macro_tag #(.MACRO_TYPE("fakeram_256x64")) u_tb_macro_tag ();
bind fakeram_256x128 tb_macro_tag #(.MACRO_TYPE("fakeram_256x128")) u_tb_macro_tag ();
bind fakeram_512x8 tb_macro_tag #(.MACRO_TYPE("fakeram_512x8")) u_tb_macro_tag ();
`endif
