// Mutant number of a schemata build, set from +mutant=N (0 runs the design as it is)
package mnf_mutant_pkg;
  int active = 0;
endpackage
