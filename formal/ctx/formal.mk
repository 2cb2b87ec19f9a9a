# Commit atomicity of the channel control

FORMAL += ctx
