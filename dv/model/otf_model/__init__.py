# Otoro-TF reference model
