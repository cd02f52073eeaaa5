# Expand -f includes of a Verilog file list into plain source paths
function expand(file,    line, parts) {
  while ((getline line < file) > 0) {
    sub(/#.*/, "", line)
    sub(/\/\/.*/, "", line)
    if (line ~ /^[ \t]*$/) continue
    n = split(line, parts, /[ \t]+/)
    if (parts[1] == "-f") expand(parts[2])
    else if (parts[1] == "") { if (parts[2] == "-f") expand(parts[3]); else print parts[2] }
    else print parts[1]
  }
  close(file)
}
{ }
BEGIN { for (i = 1; i < ARGC; i++) expand(ARGV[i]); exit }
